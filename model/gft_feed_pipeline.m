-- Feed handler decision pipeline, one rule firing per clock cycle

-- Each firing of "clock" is one cycle and its parameters are that cycle's
-- inputs from the two lines, the store and the gap timer. Every register
-- takes its next value from the values it held during the cycle. One feed,
-- sequence numbers 0 to 3, data packets of one or two messages, one cell per
-- stored packet and at most two packets a line, whose stored pulses may come
-- late. Heartbeats, session ends, learning and host commands are left out.

const
  SEQ_END: 4;
  CELLS: 2;
  PACKETS: 2;
  OUT_DEPTH: 2;
  CHAIN_DEPTH: 4;
  REQUEST_TRIES: 1;
  STORE_RECS: 2;
  -- A stored pulse may come in any cycle after its verdict, behind the
  -- line's next verdict. False gives it in the cycle after the verdict.
  LATE_PULSES: true;
  -- Route request shapes in use, of the five below
  SHAPES: 5;
  -- The store may refuse a cell request
  REFUSALS: true;
  -- Turning the interlock off gives the same-feed counterexample
  INTERLOCK: true;
  -- Stage 1 takes the entry that stage 3 writes, so an event may follow
  -- its feed's previous one two cycles behind
  BYPASS: true;
  -- Stored pulses wait while a delivery waits for the chain queue
  DELIVER_HOLD: true;
  -- A standby copy must cover expected. False keeps any copy that ends in
  -- the range in flight, which lets the front chain start above expected.
  STANDBY_COVERS: true;
  -- A delivery waits for the last LINK to have left two cycles before
  DELIVER_LINK_GUARD: true;

type
  Seq: 0..SEQ_END;
  Line: 0..1;
  CellCount: 0..CELLS;
  Tries: 0..REQUEST_TRIES;
  Age: 0..2;
  StoreCount: 0..STORE_RECS;
  -- 0 nothing, 1 to 5 a route request, 6 good verdict, 7 bad verdict
  LineAction: 0..7;

  GapState: enum {GAP_NONE, GAP_WAIT, GAP_REQUEST};
  Route: enum {ROUTE_DROP, ROUTE_CUT, ROUTE_STORE};
  Kind: enum {EV_ROUTE, EV_VERDICT, EV_STORED, EV_DELIVER, EV_TIMER, EV_LOST};
  Phase: enum {PH_IDLE, PH_ASKED, PH_ANSWERED};
  OutOp: enum {OUT_CUT, OUT_CHAIN, OUT_GAP};

  FeedState: record
    expected: Seq;
    claim_end: Seq;
    in_flight: boolean;
    flight_line: Line;
    front: boolean;
    front_start: Seq;
    front_end: Seq;
    front_cells: CellCount;
    held: boolean;
    held_start: Seq;
    held_end: Seq;
    held_cells: CellCount;
    standby: boolean;
    standby_start: Seq;
    standby_end: Seq;
    gap: GapState;
    gap_end: Seq;
    tries: Tries;
  end;

  Event: record
    valid: boolean;
    kind: Kind;
    line: Line;
    seq: Seq;
    seq_end: Seq;
    good: boolean;
    -- Set when the feed state is written after this event read it
    stale: boolean;
  end;

  -- A STORE packet from its verdict until its stored pulse is taken
  StoreRec: record
    valid: boolean;
    seq: Seq;
    seq_end: Seq;
    stored: boolean;
    good: boolean;
  end;

  LineRec: record
    route_pending: boolean;
    req_seq: Seq;
    req_end: Seq;
    rec: boolean;
    rec_final: boolean;
    rec_route: Route;
    rec_seq: Seq;
    rec_end: Seq;
    verdict_pending: boolean;
    verdict_good: boolean;
    verdict_busy: boolean;
    store: array [0..STORE_RECS-1] of StoreRec;
    stored_busy: boolean;
    answer_valid: boolean;
    answer_route: Route;
  end;

  Env: record
    phase: Phase;
    route: Route;
    -- Stored pulses still to come, oldest first
    storing: StoreCount;
    storing_good: array [0..STORE_RECS-1] of boolean;
    reserved: CellCount;
    sent: 0..PACKETS;
  end;

  OutCmd: record
    op: OutOp;
    line: Line;
    seq: Seq;
    start: Seq;
    stop: Seq;
    cells: CellCount;
  end;

  ChainOp: record
    link: boolean;
    cells: CellCount;
  end;

var
  feed: FeedState;
  lost_pending: boolean;
  timer_due: boolean;
  lines: array [Line] of LineRec;
  env: array [Line] of Env;
  s1: Event;
  s2: Event;
  s3: Event;
  -- Cell request and the store's answer a cycle later
  alloc_valid: boolean;
  alloc_line: Line;
  alloc_lose: boolean;
  reply_valid: boolean;
  reply_line: Line;
  reply_grant: boolean;
  reply_lose: boolean;
  free_cells: CellCount;
  -- Chain operations to the store, one a cycle
  chain_q: array [0..CHAIN_DEPTH-1] of ChainOp;
  chain_count: 0..CHAIN_DEPTH;
  link_age: Age;
  -- Output commands and the output unit
  out_q: array [0..OUT_DEPTH-1] of OutCmd;
  out_count: 0..OUT_DEPTH;
  out_busy: boolean;
  out_cmd: OutCmd;
  out_next: Seq;

function action_is_request(a: LineAction): boolean;
begin
  return a >= 1 & a <= SHAPES;
end;

-- Route requests as (seq, count): (0,1) (2,2) (0,2) (1,1) (1,2), so that
-- the first three already give a held chain beside a front chain
function request_seq(a: LineAction): Seq;
begin
  switch a
  case 1, 3: return 0;
  case 2: return 2;
  else return 1;
  end;
end;

function request_end(a: LineAction): Seq;
begin
  switch a
  case 1: return 1;
  case 2: return 4;
  case 3, 4: return 2;
  else return 3;
  end;
end;

-- A line's next request comes after its previous verdict is taken, which
-- the frame gap covers. A verdict may come while earlier stored pulses of the
-- line are still to come or wait to be taken.
function line_may_ask(l: Line): boolean;
begin
  return env[l].phase = PH_IDLE & !lines[l].rec & !lines[l].route_pending
       & env[l].sent < PACKETS;
end;

function store_empty(l: Line): boolean;
begin
  for i: 0..STORE_RECS-1 do
    if lines[l].store[i].valid then return false; end;
  end;
  return true;
end;

-- The frame time keeps a line's store records within their depth at the
-- line rate, which the model takes as given
function line_may_end(l: Line): boolean;
begin
  return env[l].phase = PH_ANSWERED & !lines[l].store[STORE_RECS-1].valid
       & (LATE_PULSES | env[l].storing = 0);
end;

procedure clear_line(var r: LineRec);
begin
  undefine r;
  r.route_pending := false;
  r.rec := false;
  r.verdict_pending := false;
  r.verdict_busy := false;
  for i: 0..STORE_RECS-1 do
    r.store[i].valid := false;
  end;
  r.stored_busy := false;
  r.answer_valid := false;
end;

-- The head store record leaves and the others move up
procedure store_pop(var r: LineRec);
begin
  for i: 0..STORE_RECS-2 do
    r.store[i] := r.store[i + 1];
  end;
  undefine r.store[STORE_RECS-1];
  r.store[STORE_RECS-1].valid := false;
end;

procedure clear_state(var f: FeedState);
begin
  undefine f;
  f.expected := 0;
  f.claim_end := 0;
  f.in_flight := false;
  f.front := false;
  f.front_cells := 0;
  f.held := false;
  f.held_cells := 0;
  f.standby := false;
  f.gap := GAP_NONE;
  f.tries := 0;
end;

procedure clear_event(var e: Event);
begin
  undefine e;
  e.valid := false;
end;

-- Idle fields are left undefined, so equal states hash equal
procedure tidy(var f: FeedState);
begin
  if !f.in_flight then undefine f.flight_line; end;
  if !f.front then
    undefine f.front_start;
    undefine f.front_end;
    f.front_cells := 0;
  end;
  if !f.held then
    undefine f.held_start;
    undefine f.held_end;
    f.held_cells := 0;
  end;
  if !f.standby then
    undefine f.standby_start;
    undefine f.standby_end;
  end;
  if f.gap = GAP_NONE then
    undefine f.gap_end;
    f.tries := 0;
  end;
end;

function same_state(a: FeedState; b: FeedState): boolean;
begin
  return a.expected = b.expected & a.claim_end = b.claim_end
       & a.in_flight = b.in_flight & a.front = b.front & a.held = b.held
       & a.standby = b.standby & a.gap = b.gap & a.tries = b.tries
       & (!a.in_flight | a.flight_line = b.flight_line)
       & (!a.front | (a.front_start = b.front_start
                      & a.front_end = b.front_end
                      & a.front_cells = b.front_cells))
       & (!a.held | (a.held_start = b.held_start & a.held_end = b.held_end
                     & a.held_cells = b.held_cells))
       & (!a.standby | (a.standby_start = b.standby_start
                        & a.standby_end = b.standby_end))
       & (a.gap = GAP_NONE | a.gap_end = b.gap_end);
end;

function chain_links(): boolean;
begin
  for i: 0..CHAIN_DEPTH-1 do
    if i < chain_count & chain_q[i].link then return true; end;
  end;
  return false;
end;

-- Events in stages 1 to 3 that may push output commands or chain operations
function out_need(k: Kind): 0..1;
begin
  if k = EV_DELIVER | k = EV_TIMER | k = EV_LOST then return 1; end;
  return 0;
end;

function chain_need(k: Kind): 0..3;
begin
  if k = EV_VERDICT then return 3; end;
  if k = EV_STORED then return 2; end;
  return 0;
end;

function out_reserved(): 0..3;
var n: 0..3;
begin
  n := 0;
  if s1.valid then n := n + out_need(s1.kind); end;
  if s2.valid then n := n + out_need(s2.kind); end;
  if s3.valid then n := n + out_need(s3.kind); end;
  return n;
end;

function chain_reserved(): 0..9;
var n: 0..9;
begin
  n := 0;
  if s1.valid then n := n + chain_need(s1.kind); end;
  if s2.valid then n := n + chain_need(s2.kind); end;
  if s3.valid then n := n + chain_need(s3.kind); end;
  return n;
end;

function has_room(k: Kind): boolean;
begin
  return out_count + out_reserved() + out_need(k) <= OUT_DEPTH
       & chain_count + chain_reserved() + chain_need(k) <= CHAIN_DEPTH;
end;

function feed_kind(k: Kind): boolean;
begin
  return k = EV_DELIVER | k = EV_TIMER | k = EV_LOST;
end;

-- Interlock: stage 0 holds an event back while stage 1 carries the feed,
-- and a feed event also while a feed event is in stage 2 or 3
function line_blocked(): boolean;
begin
  return INTERLOCK & s1.valid;
end;

function feed_blocked(): boolean;
begin
  return INTERLOCK & (s1.valid | (s2.valid & feed_kind(s2.kind))
                      | (s3.valid & feed_kind(s3.kind)));
end;

function standby_cells(): 0..1;
begin
  if feed.standby then return 1; else return 0; end;
end;

function event_cells(e: Event): 0..1;
begin
  if e.valid & e.kind = EV_STORED then return 1; else return 0; end;
end;

function queued_free_cells(): 0..CELLS * CHAIN_DEPTH;
var n: 0..CELLS * CHAIN_DEPTH;
begin
  n := 0;
  for i: 0..CHAIN_DEPTH-1 do
    if i < chain_count & !chain_q[i].link then n := n + chain_q[i].cells; end;
  end;
  return n;
end;

function out_cells(): 0..CELLS * (OUT_DEPTH + 1);
var n: 0..CELLS * (OUT_DEPTH + 1);
begin
  n := 0;
  for i: 0..OUT_DEPTH-1 do
    if i < out_count & out_q[i].op = OUT_CHAIN then n := n + out_q[i].cells; end;
  end;
  if out_busy & out_cmd.op = OUT_CHAIN then n := n + out_cmd.cells; end;
  return n;
end;

startstate "after reset and the store's sweep"
begin
  clear_state(feed);
  lost_pending := false;
  timer_due := false;
  for l: Line do
    clear_line(lines[l]);
    undefine env[l];
    env[l].phase := PH_IDLE;
    env[l].storing := 0;
    env[l].reserved := 0;
    env[l].sent := 0;
  end;
  clear_event(s1);
  clear_event(s2);
  clear_event(s3);
  alloc_valid := false;
  undefine alloc_line;
  undefine alloc_lose;
  reply_valid := false;
  undefine reply_line;
  undefine reply_grant;
  undefine reply_lose;
  free_cells := CELLS;
  undefine chain_q;
  chain_count := 0;
  link_age := 2;
  undefine out_q;
  out_count := 0;
  out_busy := false;
  undefine out_cmd;
  out_next := 0;
end;

ruleset a0: LineAction; a1: LineAction; p0: boolean; p1: boolean; refuse: boolean;
        expire: boolean do
  rule "clock"
    -- Lines: a request only when idle and a verdict only after the answer.
    -- The store gives a line's stored pulses in order, each in any cycle
    -- after its verdict.
    (a0 = 0 | (action_is_request(a0) & line_may_ask(0))
            | ((a0 = 6 | a0 = 7) & line_may_end(0)))
    & (a1 = 0 | (action_is_request(a1) & line_may_ask(1))
            | ((a1 = 6 | a1 = 7) & line_may_end(1)))
    & (!p0 | env[0].storing > 0) & (!p1 | env[1].storing > 0)
    & (LATE_PULSES | ((env[0].storing > 0) = p0 & (env[1].storing > 0) = p1))
    & (!refuse | (REFUSALS & alloc_valid))
    & (!expire | (feed.gap != GAP_NONE & !feed.in_flight & !feed.front
                  & !timer_due))
  ==>
  var next: FeedState;
      f: FeedState;
      next_lines: array [Line] of LineRec;
      next_env: array [Line] of Env;
      next_s1: Event;
      e: Event;
      pulse: boolean;
      placed: boolean;
      want_deliver: boolean;
      next_lost_pending: boolean;
      next_timer_due: boolean;
      next_alloc_valid: boolean;
      next_alloc_line: Line;
      next_alloc_lose: boolean;
      next_reply_valid: boolean;
      next_free: 0..2 * CELLS;
      push_out: boolean;
      push_cmd: OutCmd;
      chain_push: array [0..2] of ChainOp;
      chain_pushes: 0..3;
      cut_ready: boolean;
      picked: boolean;
      act: LineAction;
      s: Seq;
      t: Seq;
      progress: boolean;
      declare_lost: boolean;
      join: boolean;
      link_now: boolean;
  begin
    next := feed;
    next_lines := lines;
    next_env := env;
    next_lost_pending := lost_pending;
    next_timer_due := timer_due;
    next_free := free_cells;
    next_alloc_valid := false;
    undefine next_alloc_line;
    undefine next_alloc_lose;
    push_out := false;
    undefine push_cmd;
    undefine chain_push;
    chain_pushes := 0;
    cut_ready := !out_busy & out_count = 0;
    clear_event(next_s1);

    -- Gap timer
    if expire then next_timer_due := true; end;

    -- Pulses from the lines and the store. A stored pulse belongs to the
    -- oldest store record still waiting for one.
    for l: Line do
      if l = 0 then pulse := p0; else pulse := p1; end;
      if pulse then
        placed := false;
        for i: 0..STORE_RECS-1 do
          if !placed & lines[l].store[i].valid & !lines[l].store[i].stored then
            next_lines[l].store[i].stored := true;
            next_lines[l].store[i].good := env[l].storing_good[0];
            placed := true;
          end;
        end;
        if !placed then error "stored pulse without its verdict"; end;
        if !env[l].storing_good[0] then
          next_free := next_free + 1;
        end;
        next_env[l].reserved := next_env[l].reserved - 1;
        for i: 0..STORE_RECS-2 do
          if i + 1 < env[l].storing then
            next_env[l].storing_good[i] := env[l].storing_good[i + 1];
          else
            undefine next_env[l].storing_good[i];
          end;
        end;
        undefine next_env[l].storing_good[STORE_RECS-1];
        next_env[l].storing := env[l].storing - 1;
      end;
    end;
    for l: Line do
      if l = 0 then act := a0; else act := a1; end;
      if action_is_request(act) then
        if lines[l].route_pending then error "route request overwritten"; end;
        next_lines[l].route_pending := true;
        next_lines[l].req_seq := request_seq(act);
        next_lines[l].req_end := request_end(act);
        next_env[l].phase := PH_ASKED;
        next_env[l].sent := env[l].sent + 1;
      elsif act = 6 | act = 7 then
        if !lines[l].rec | !lines[l].rec_final then
          error "verdict without an answered route";
        end;
        if lines[l].verdict_pending then error "verdict overwritten"; end;
        next_lines[l].verdict_pending := true;
        next_lines[l].verdict_good := act = 6;
        next_env[l].phase := PH_IDLE;
        -- A STORE verdict opens the line's next store record at once
        if env[l].route = ROUTE_STORE then
          next_env[l].storing_good[next_env[l].storing] := act = 6;
          next_env[l].storing := next_env[l].storing + 1;
          placed := false;
          for i: 0..STORE_RECS-1 do
            if !placed & !next_lines[l].store[i].valid then
              next_lines[l].store[i].valid := true;
              next_lines[l].store[i].seq := lines[l].rec_seq;
              next_lines[l].store[i].seq_end := lines[l].rec_end;
              next_lines[l].store[i].stored := false;
              undefine next_lines[l].store[i].good;
              placed := true;
            end;
          end;
          if !placed then error "store records overflow"; end;
        end;
        undefine next_env[l].route;
        -- The output unit ends the cut-through packet with its verdict
        if env[l].route = ROUTE_CUT then
          if !out_busy | out_cmd.op != OUT_CUT | out_cmd.line != l then
            error "verdict of a cut-through packet the output is not carrying";
          end;
          if act = 6 then out_next := out_cmd.stop; end;
          out_busy := false;
          undefine out_cmd;
        end;
      end;
      if lines[l].answer_valid then
        if env[l].phase != PH_ASKED then error "answer nobody asked for"; end;
        next_env[l].phase := PH_ANSWERED;
        next_env[l].route := lines[l].answer_route;
        next_lines[l].answer_valid := false;
        undefine next_lines[l].answer_route;
      end;
    end;

    -- Verdicts and stored pulses that need no feed state
    for l: Line do
      if lines[l].verdict_pending & !lines[l].verdict_busy
         & lines[l].rec_route != ROUTE_CUT then
        next_lines[l].verdict_pending := false;
        undefine next_lines[l].verdict_good;
        next_lines[l].rec := false;
        undefine next_lines[l].rec_final;
        undefine next_lines[l].rec_route;
        undefine next_lines[l].rec_seq;
        undefine next_lines[l].rec_end;
      end;
    end;

    -- A stored packet that ended bad is already free
    for l: Line do
      if lines[l].store[0].valid & lines[l].store[0].stored & !lines[l].store[0].good then
        store_pop(next_lines[l]);
      end;
    end;

    -- Stage 3: decide and write the feed state
    if s3.valid then
      e := s3;
      f := feed;
      if e.stale then
        error "decision read stale feed state";
      end;
      progress := false;
      declare_lost := false;
      join := false;

      switch e.kind
      case EV_ROUTE:
        s := e.seq;
        t := e.seq_end;
        next_lines[e.line].rec := true;
        next_lines[e.line].rec_seq := s;
        next_lines[e.line].rec_end := t;
        if t <= f.expected | (f.front & t <= f.front_end)
           | (f.held & f.held_start <= s & t <= f.held_end) then
          next_lines[e.line].rec_final := true;
          next_lines[e.line].rec_route := ROUTE_DROP;
          next_lines[e.line].answer_valid := true;
          next_lines[e.line].answer_route := ROUTE_DROP;
        elsif !f.in_flight & !f.front & !f.standby & s <= f.claim_end
              & f.claim_end < t & cut_ready then
          next.in_flight := true;
          next.flight_line := e.line;
          next.claim_end := t;
          push_out := true;
          push_cmd.op := OUT_CUT;
          push_cmd.line := e.line;
          push_cmd.seq := f.claim_end;
          push_cmd.start := s;
          push_cmd.stop := t;
          push_cmd.cells := 0;
          next_lines[e.line].rec_final := true;
          next_lines[e.line].rec_route := ROUTE_CUT;
          next_lines[e.line].answer_valid := true;
          next_lines[e.line].answer_route := ROUTE_CUT;
        else
          next_alloc_valid := true;
          next_alloc_line := e.line;
          next_alloc_lose := f.gap != GAP_NONE | s > f.expected;
          next_lines[e.line].rec_final := false;
          next_lines[e.line].rec_route := ROUTE_STORE;
        end;

      case EV_VERDICT:
        next_lines[e.line].verdict_pending := false;
        next_lines[e.line].verdict_busy := false;
        undefine next_lines[e.line].verdict_good;
        next_lines[e.line].rec := false;
        undefine next_lines[e.line].rec_final;
        undefine next_lines[e.line].rec_route;
        undefine next_lines[e.line].rec_seq;
        undefine next_lines[e.line].rec_end;
        if !f.in_flight | f.flight_line != e.line then
          error "verdict of a packet not in flight";
        end;
        next.in_flight := false;
        if e.good then
          next.expected := f.claim_end;
          progress := true;
          if f.standby then
            chain_push[chain_pushes].link := false;
            chain_push[chain_pushes].cells := 1;
            chain_pushes := chain_pushes + 1;
            next.standby := false;
          end;
          if f.front & f.front_end <= f.claim_end then
            chain_push[chain_pushes].link := false;
            chain_push[chain_pushes].cells := f.front_cells;
            chain_pushes := chain_pushes + 1;
            next.front := false;
          end;
          if f.held & f.held_end <= f.claim_end then
            chain_push[chain_pushes].link := false;
            chain_push[chain_pushes].cells := f.held_cells;
            chain_pushes := chain_pushes + 1;
            next.held := false;
          elsif f.held & f.held_start <= f.claim_end then
            if next.front then error "held chain reached behind a front chain"; end;
            next.front := true;
            next.front_start := f.held_start;
            next.front_end := f.held_end;
            next.front_cells := f.held_cells;
            next.held := false;
          end;
        else
          next.claim_end := f.expected;
          if f.standby then
            if !f.front then
              next.front := true;
              next.front_start := f.standby_start;
              next.front_end := f.standby_end;
              next.front_cells := 1;
            else
              chain_push[chain_pushes].link := false;
              chain_push[chain_pushes].cells := 1;
              chain_pushes := chain_pushes + 1;
            end;
            next.standby := false;
          end;
        end;

      case EV_STORED:
        s := e.seq;
        t := e.seq_end;
        next_lines[e.line].stored_busy := false;
        store_pop(next_lines[e.line]);
        if t <= f.expected | (f.front & t <= f.front_end)
           | (f.held & f.held_start <= s & t <= f.held_end) then
          chain_push[0].link := false;
          chain_push[0].cells := 1;
          chain_pushes := 1;
        elsif f.in_flight & f.expected < t & t <= f.claim_end
              & (s <= f.expected | !STANDBY_COVERS) then
          if !f.standby then
            next.standby := true;
            next.standby_start := s;
            next.standby_end := t;
          else
            chain_push[0].link := false;
            chain_push[0].cells := 1;
            chain_pushes := 1;
          end;
        elsif f.in_flight & f.expected < t & t <= f.claim_end then
          chain_push[0].link := false;
          chain_push[0].cells := 1;
          chain_pushes := 1;
        elsif f.front & s <= f.front_end & f.front_end < t then
          chain_push[0].link := true;
          chain_push[0].cells := 0;
          chain_pushes := 1;
          next.front_end := t;
          next.front_cells := f.front_cells + 1;
        elsif !f.front & s <= f.expected & f.expected < t then
          next.front := true;
          next.front_start := s;
          next.front_end := t;
          next.front_cells := 1;
        elsif f.expected < s & (!f.front | f.front_end < s) then
          if !f.held then
            next.held := true;
            next.held_start := s;
            next.held_end := t;
            next.held_cells := 1;
          elsif s < f.held_start & f.held_start <= t then
            chain_push[0].link := true;
            chain_push[0].cells := 0;
            chain_pushes := 1;
            next.held_start := s;
            if f.held_end < t then next.held_end := t; end;
            next.held_cells := f.held_cells + 1;
          elsif f.held_start <= s & s <= f.held_end & f.held_end < t then
            chain_push[0].link := true;
            chain_push[0].cells := 0;
            chain_pushes := 1;
            next.held_end := t;
            next.held_cells := f.held_cells + 1;
          else
            chain_push[0].link := false;
            chain_push[0].cells := 1;
            chain_pushes := 1;
          end;
        else
          chain_push[0].link := false;
          chain_push[0].cells := 1;
          chain_pushes := 1;
        end;

      case EV_DELIVER:
        if f.front & !f.in_flight & chain_count = 0
           & (link_age >= 1 | !DELIVER_LINK_GUARD) then
          push_out := true;
          push_cmd.op := OUT_CHAIN;
          push_cmd.seq := f.expected;
          push_cmd.start := f.front_start;
          push_cmd.stop := f.front_end;
          push_cmd.cells := f.front_cells;
          next.expected := f.front_end;
          next.claim_end := f.front_end;
          next.front := false;
          progress := true;
        end;

      case EV_TIMER:
        if timer_due & !f.in_flight & !f.front then
          if f.gap = GAP_WAIT & REQUEST_TRIES > 0 then
            next.gap := GAP_REQUEST;
            next.tries := 1;
          elsif f.gap = GAP_REQUEST & f.tries < REQUEST_TRIES then
            next.tries := f.tries + 1;
          elsif f.gap != GAP_NONE then
            declare_lost := true;
          end;
          next_timer_due := false;
        end;

      case EV_LOST:
        -- The mark waits while a decision just ahead closed the gap for a time
        if f.gap != GAP_NONE & !f.in_flight & !f.front then
          declare_lost := true;
          next_lost_pending := false;
        elsif f.gap = GAP_NONE then
          next_lost_pending := false;
        end;
      end;

      -- Join when the front chain reaches the held chain. A standby copy
      -- that becomes the front chain can reach it too.
      if next.front & next.held & next.held_start <= next.front_end then
        chain_push[chain_pushes].link := true;
        chain_push[chain_pushes].cells := 0;
        chain_pushes := chain_pushes + 1;
        if next.front_end < next.held_end then
          next.front_end := next.held_end;
        end;
        next.front_cells := next.front_cells + next.held_cells;
        next.held := false;
        join := true;
      end;
      if next.held & next.gap != GAP_NONE then
        next.gap_end := next.held_start;
      end;

      -- Gap declared lost: marker, expected moves to its end, held flows
      if declare_lost then
        push_out := true;
        push_cmd.op := OUT_GAP;
        push_cmd.seq := f.expected;
        push_cmd.start := f.expected;
        push_cmd.stop := f.gap_end;
        push_cmd.cells := 0;
        next.expected := f.gap_end;
        next.claim_end := f.gap_end;
        next.gap := GAP_NONE;
        next.tries := 0;
        next_timer_due := false;
        if f.held & f.held_start <= f.gap_end then
          next.front := true;
          next.front_start := f.held_start;
          next.front_end := f.held_end;
          next.front_cells := f.held_cells;
          next.held := false;
        end;
      end;

      -- Progress closes a gap whose end is reached, or restarts its wait
      if progress & next.gap != GAP_NONE then
        if next.gap_end <= next.expected then
          next.gap := GAP_NONE;
        else
          next.gap := GAP_WAIT;
        end;
        next.tries := 0;
        next_timer_due := false;
      end;

      -- Gap opens on a held chain with nothing ahead of it
      if next.gap = GAP_NONE & next.held & !next.front & !next.in_flight then
        next.gap := GAP_WAIT;
        next.gap_end := next.held_start;
        next.tries := 0;
        next_timer_due := false;
      end;
      tidy(next);
    end;

    -- Store answer seen: the route answer goes out a cycle later
    if reply_valid then
      if !lines[reply_line].rec | lines[reply_line].rec_final
         | lines[reply_line].rec_route != ROUTE_STORE then
        error "cell answer for no waiting route";
      end;
      next_lines[reply_line].rec_final := true;
      next_lines[reply_line].answer_valid := true;
      if reply_grant then
        next_lines[reply_line].answer_route := ROUTE_STORE;
      else
        next_lines[reply_line].rec_route := ROUTE_DROP;
        next_lines[reply_line].answer_route := ROUTE_DROP;
        if reply_lose then next_lost_pending := true; end;
      end;
    end;

    -- Store: grants when a cell is free and the quota allows
    next_reply_valid := alloc_valid;
    if alloc_valid then
      reply_line := alloc_line;
      reply_lose := alloc_lose;
      reply_grant := !refuse & free_cells > 0;
      if reply_grant then
        next_free := next_free - 1;
        next_env[alloc_line].reserved := next_env[alloc_line].reserved + 1;
      end;
    else
      undefine reply_line;
      undefine reply_grant;
      undefine reply_lose;
    end;
    alloc_valid := next_alloc_valid;
    if next_alloc_valid then
      alloc_line := next_alloc_line;
      alloc_lose := next_alloc_lose;
    else
      undefine alloc_line;
      undefine alloc_lose;
    end;
    reply_valid := next_reply_valid;

    -- Stage 0: route requests first, then line events, then the feed. A
    -- waiting delivery holds stored pulses back until it has gone.
    picked := false;
    want_deliver := feed.front & !feed.in_flight & has_room(EV_DELIVER);
    if !line_blocked() then
      for l: Line do
        if !picked & lines[l].route_pending then
          picked := true;
          next_s1.valid := true;
          next_s1.kind := EV_ROUTE;
          next_s1.line := l;
          next_s1.seq := lines[l].req_seq;
          next_s1.seq_end := lines[l].req_end;
          next_lines[l].route_pending := false;
          undefine next_lines[l].req_seq;
          undefine next_lines[l].req_end;
        end;
      end;
      for l: Line do
        if !picked & lines[l].verdict_pending & !lines[l].verdict_busy
           & lines[l].rec_route = ROUTE_CUT & has_room(EV_VERDICT) then
          picked := true;
          next_s1.valid := true;
          next_s1.kind := EV_VERDICT;
          next_s1.line := l;
          next_s1.good := lines[l].verdict_good;
          next_lines[l].verdict_busy := true;
        end;
      end;
      for l: Line do
        if !picked & lines[l].store[0].valid & lines[l].store[0].stored
           & lines[l].store[0].good & !lines[l].stored_busy
           & has_room(EV_STORED) & !(DELIVER_HOLD & want_deliver) then
          picked := true;
          next_s1.valid := true;
          next_s1.kind := EV_STORED;
          next_s1.line := l;
          next_s1.seq := lines[l].store[0].seq;
          next_s1.seq_end := lines[l].store[0].seq_end;
          next_lines[l].stored_busy := true;
        end;
      end;
    end;
    if !feed_blocked() then
      if !picked & lost_pending & !feed.in_flight & !feed.front
         & has_room(EV_LOST) then
        picked := true;
        next_s1.valid := true;
        next_s1.kind := EV_LOST;
      end;
      if !picked & timer_due & !feed.in_flight & !feed.front
         & has_room(EV_TIMER) then
        picked := true;
        next_s1.valid := true;
        next_s1.kind := EV_TIMER;
      end;
      if !picked & want_deliver & chain_count = 0 & chain_reserved() = 0 then
        picked := true;
        next_s1.valid := true;
        next_s1.kind := EV_DELIVER;
      end;
    end;

    -- Stages 1 and 2: the state is read in stage 1
    s3 := s2;
    s2 := s1;
    if s2.valid then s2.stale := false; end;
    if !same_state(next, feed) then
      if s2.valid & !BYPASS then s2.stale := true; end;
      if s3.valid then s3.stale := true; end;
    end;
    s1 := next_s1;

    -- Chain operations leave one a cycle
    if link_age < 2 then link_age := link_age + 1; end;
    if chain_count > 0 then
      if chain_q[0].link then
        link_age := 0;
      else
        next_free := next_free + chain_q[0].cells;
      end;
      for i: 0..CHAIN_DEPTH-2 do chain_q[i] := chain_q[i + 1]; end;
      undefine chain_q[CHAIN_DEPTH-1];
      chain_count := chain_count - 1;
    end;
    for i: 0..2 do
      if i < chain_pushes then
        if chain_count = CHAIN_DEPTH then error "chain queue overflow"; end;
        chain_q[chain_count] := chain_push[i];
        chain_count := chain_count + 1;
      end;
    end;

    -- Output unit: takes the next command when idle
    if out_busy & out_cmd.op = OUT_CHAIN then
      next_free := next_free + out_cmd.cells;
      out_busy := false;
      undefine out_cmd;
    elsif !out_busy & out_count > 0 then
      out_cmd := out_q[0];
      for i: 0..OUT_DEPTH-2 do out_q[i] := out_q[i + 1]; end;
      undefine out_q[OUT_DEPTH-1];
      out_count := out_count - 1;
      if out_cmd.seq > out_next then
        error "messages skipped without a gap marker";
      end;
      if out_cmd.seq < out_next then
        error "messages delivered twice";
      end;
      switch out_cmd.op
      case OUT_CUT:
        out_busy := true;
      case OUT_CHAIN:
        if out_cmd.start > out_cmd.seq then
          error "chain starts above expected";
        end;
        if chain_links() | link_age < 2 then
          error "chain read before its last link is in";
        end;
        out_next := out_cmd.stop;
        out_busy := true;
      case OUT_GAP:
        out_next := out_cmd.stop;
        undefine out_cmd;
      end;
    end;
    if push_out then
      if out_count = OUT_DEPTH then error "output queue overflow"; end;
      out_q[out_count] := push_cmd;
      out_count := out_count + 1;
    end;

    feed := next;
    lost_pending := next_lost_pending;
    timer_due := next_timer_due;
    lines := next_lines;
    env := next_env;
    free_cells := next_free;
  end;
end;

-- Both lines have sent their packets and everything has drained. Starting
-- over leads to a known state, so only a state that cannot move on any more
-- stutters, and that is reported as a deadlock.
rule "exchange starts over"
  forall l: Line do
    env[l].sent = PACKETS & env[l].phase = PH_IDLE & env[l].storing = 0
    & !lines[l].route_pending & !lines[l].rec & !lines[l].verdict_pending
    & store_empty(l) & !lines[l].answer_valid
  end
  & !s1.valid & !s2.valid & !s3.valid & !alloc_valid & !reply_valid
  & chain_count = 0 & out_count = 0 & !out_busy & !lost_pending & !timer_due
  & feed.gap = GAP_NONE & !feed.front & !feed.held & !feed.in_flight
==>
begin
  clear_state(feed);
  for l: Line do
    clear_line(lines[l]);
    env[l].sent := 0;
  end;
  link_age := 2;
  out_next := 0;
  free_cells := CELLS;
end;

-- Checks

function stage_cells(): 0..3;
begin
  return event_cells(s1) + event_cells(s2) + event_cells(s3);
end;

function line_cells(): 0..2 * CELLS;
var n: 0..2 * CELLS;
begin
  n := 0;
  for l: Line do
    n := n + env[l].reserved;
    for i: 0..STORE_RECS-1 do
      if lines[l].store[i].valid & lines[l].store[i].stored & lines[l].store[i].good
         & !(i = 0 & lines[l].stored_busy) then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

invariant "no cell is lost or duplicated"
  free_cells + line_cells() + stage_cells() + standby_cells()
  + feed.front_cells + feed.held_cells + queued_free_cells() + out_cells()
  = CELLS;

invariant "claim_end equals expected with nothing in flight"
  feed.in_flight | feed.claim_end = feed.expected;

invariant "front chain covers expected"
  !feed.front | (feed.front_start <= feed.expected
                 & feed.expected < feed.front_end);

invariant "held chain lies above expected and the front chain"
  !feed.held | (feed.expected < feed.held_start
                & (!feed.front | feed.front_end < feed.held_start));

invariant "standby copy covers expected within the range in flight"
  !feed.standby | (feed.in_flight & feed.standby_end <= feed.claim_end
                   & feed.expected < feed.standby_end
                   & (!STANDBY_COVERS | feed.standby_start <= feed.expected));

invariant "gap ends at the held chain"
  feed.gap = GAP_NONE | !feed.held | feed.gap_end = feed.held_start;

invariant "open gap lies above expected"
  feed.gap = GAP_NONE | feed.expected < feed.gap_end;

invariant "strategy is never ahead of expected"
  out_next <= feed.claim_end;

cover "both lines ask for one range" lines[0].route_pending
  & lines[1].route_pending;
-- Only late stored pulses leave a line with two store records
cover "two store records on a line" !LATE_PULSES
  | lines[0].store[1].valid | lines[1].store[1].valid;
cover "stage 1 takes the entry from stage 3" s1.valid & s3.valid;
cover "stored pulse held for a delivery" feed.front & !feed.in_flight
  & exists l: Line do lines[l].store[0].valid & lines[l].store[0].stored end;
cover "standby copy taken" feed.standby;
cover "front chain of two packets" feed.front & feed.front_cells >= 2;
cover "front and held chains at once" feed.front & feed.held;
cover "request out for a gap" feed.gap = GAP_REQUEST;
cover "gap marker given" out_busy = false & out_count > 0
  & out_q[0].op = OUT_GAP;
