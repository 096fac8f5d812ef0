-- ============================================================================
-- sal_pipeline.m : tracker table and filter bank, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes and decided rules
-- ============================================================================

const
  TRACKER_COUNT   : 4;
  RESERVED        : 2;
  VICTIM_ONLY     : 1;
  LINE_COUNT      : 3;
  PORT_COUNT      : 2;
  INGRESS_SLOTS   : 2;
  CLAIM_SLOTS     : 2;

  -- Six at full size. Any value above TRACKER_COUNT - RESERVED - 1 lets a
  -- writeback stream keep an ordinary request out for good.
  WRITEBACK_LIMIT : 1;

  -- Setting one of these false gives the design without that rule.
  START_AFTER_PREDECESSOR : true;
  CAP_WRITEBACKS          : true;
  CLOSE_SET_FOR_VICTIM    : true;
  VICTIM_AHEAD_OF_IDLE    : true;
  VICTIM_BEHIND_STARTED   : true;
  ADMIT_IN_LINE_ORDER     : true;
  HOLD_OVER_LINE_LIMIT    : true;
  ONE_REQUEST_PER_PORT    : true;

-- ============================================================================
-- Types
-- ============================================================================

type
  Tracker      : scalarset(TRACKER_COUNT);
  Line         : scalarset(LINE_COUNT);
  Port         : scalarset(PORT_COUNT);
  Rank         : 0..TRACKER_COUNT - 1;
  TrackerCount : 0..TRACKER_COUNT;
  IngressIndex : 0..INGRESS_SLOTS - 1;
  IngressCount : 0..INGRESS_SLOTS;
  ClaimIndex   : 0..CLAIM_SLOTS - 1;
  ClaimCount   : 0..CLAIM_SLOTS;

  -- ORDINARY allocates in the filter, WRITEBACK looks up without
  -- allocating, NO_SNOOP makes no filter op.
  Kind : enum {
    ORDINARY,
    NO_SNOOP,
    WRITEBACK,
    VICTIM
  };

  Phase : enum {
    PLACING,
    QUEUED,
    HEAD,
    RETRY,
    READING,
    EXTERNAL,
    RESPOND,
    ACK,
    DONE
  };

  Request : record
    kind   : Kind;
    line   : Line;
    port   : Port;
  end;

  TrackerEntry : record
    valid    : boolean;
    kind     : Kind;
    line     : Line;
    port     : Port;
    phase    : Phase;
    rank     : Rank;
    has_next : boolean;
    next     : Tracker;
    has_pred : boolean;
    pred     : Tracker;
  end;

  FilterEntry : record
    valid : boolean;
    tag   : Line;
  end;

  TrackerTable : array [Tracker] of TrackerEntry;

-- ============================================================================
-- State
-- ============================================================================

var
  trackers      : TrackerTable;
  ingress       : array [IngressIndex] of Request;
  ingress_count : IngressCount;
  entry         : FilterEntry;
  write_pending : boolean;
  write_value   : FilterEntry;
  claims        : array [ClaimIndex] of Tracker;
  claim_count   : ClaimCount;
  reserved      : ClaimCount;

  -- checker state, set while some cluster may still hold the line
  held          : array [Line] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function is_started(var t : TrackerEntry) : boolean;
begin
  return t.valid
       & (t.phase = EXTERNAL | t.phase = RESPOND | t.phase = ACK | t.phase = DONE);
end;

function has_responded(var t : TrackerEntry) : boolean;
begin
  return t.valid & (t.phase = ACK | t.phase = DONE);
end;

function is_linked(var t : TrackerEntry) : boolean;
begin
  return t.valid & t.phase != PLACING;
end;

function is_head(var t : TrackerEntry) : boolean;
begin
  return is_linked(t) & t.phase != QUEUED;
end;

function predecessor_started(var table : TrackerTable; t : Tracker) : boolean;
begin
  return !START_AFTER_PREDECESSOR | !table[t].has_pred | is_started(table[table[t].pred]);
end;

function predecessor_responded(var table : TrackerTable; t : Tracker) : boolean;
begin
  return !table[t].has_pred | has_responded(table[table[t].pred]);
end;

function free_count(var table : TrackerTable) : TrackerCount;
var
  count : TrackerCount;
begin
  count := 0;
  for t : Tracker do
    if !table[t].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function valid_count(var table : TrackerTable) : TrackerCount;
begin
  return TRACKER_COUNT - free_count(table);
end;

function writeback_count(var table : TrackerTable) : TrackerCount;
var
  count : TrackerCount;
begin
  count := 0;
  for t : Tracker do
    if table[t].valid & table[t].kind = WRITEBACK then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function claim_position(t : Tracker) : ClaimCount;
var
  position : ClaimCount;
begin
  position := claim_count;
  for i : ClaimIndex do
    if i < claim_count & claims[i] = t & position = claim_count then
      position := i;
    endif;
  endfor;
  return position;
end;

-- Rule R7: a port holds at most one request at the ingress
function port_waiting(port : Port) : boolean;
begin
  return exists i : IngressIndex do i < ingress_count & ingress[i].port = port endexists;
end;

-- Rule R6 with a limit of one, applied to every port but to writebacks,
-- which I/O ports never send. A cluster never sends a second request to a
-- line (requester rule 2), so the hold changes nothing for it.
function port_on_line(var table : TrackerTable; request : Request) : boolean;
begin
  return HOLD_OVER_LINE_LIMIT & request.kind != WRITEBACK
       & exists t : Tracker do
           table[t].valid & table[t].kind != VICTIM & table[t].kind != WRITEBACK
           & table[t].port = request.port & table[t].line = request.line
         endexists;
end;

-- Section 5.2: requests of one line that are not held go in handshake order
function older_on_line(var table : TrackerTable; position : IngressIndex) : boolean;
begin
  return exists i : IngressIndex do
           i < position & ingress[i].line = ingress[position].line
           & !port_on_line(table, ingress[i])
         endexists;
end;

function needs_filter(kind : Kind) : boolean;
begin
  return kind = ORDINARY | kind = WRITEBACK;
end;

-- A tracker is ready for the bank when it heads its line, has not started,
-- its ID predecessor has started and any retry claim has been met.
function ready_for_bank(var table : TrackerTable; t : Tracker) : boolean;
begin
  return table[t].valid & needs_filter(table[t].kind)
       & (table[t].phase = HEAD
          | table[t].phase = RETRY & claim_position(t) < reserved)
       & predecessor_started(table, t);
end;

function reading_tracker_exists(var table : TrackerTable) : boolean;
begin
  return exists t : Tracker do table[t].valid & table[t].phase = READING endexists;
end;

function placing_tracker_exists(var table : TrackerTable) : boolean;
begin
  return exists t : Tracker do table[t].valid & table[t].phase = PLACING endexists;
end;

function hit_deciding() : boolean;
begin
  return exists t : Tracker do
           trackers[t].valid & trackers[t].phase = READING
           & entry.valid & entry.tag = trackers[t].line
         endexists;
end;

-- ============================================================================
-- Table updates
-- ============================================================================

procedure clear_tracker(t : Tracker);
begin
  trackers[t].valid := false;
  undefine trackers[t].kind;
  undefine trackers[t].line;
  undefine trackers[t].port;
  undefine trackers[t].phase;
  undefine trackers[t].rank;
  trackers[t].has_next := false;
  undefine trackers[t].next;
  trackers[t].has_pred := false;
  undefine trackers[t].pred;
end;

-- A head with no filter op starts as soon as it heads the line, provided its
-- ID predecessor has started.
procedure become_head(t : Tracker);
begin
  if trackers[t].kind = VICTIM
     | trackers[t].kind = NO_SNOOP & predecessor_started(trackers, t) then
    trackers[t].phase := EXTERNAL;
  else
    trackers[t].phase := HEAD;
  endif;
end;

procedure remove_claim(t : Tracker);
var
  position : ClaimCount;
begin
  position := claim_position(t);
  if position < claim_count then
    for i : ClaimIndex do
      if i >= position & i + 1 < claim_count then
        claims[i] := claims[i + 1];
      endif;
    endfor;
    claim_count := claim_count - 1;
    undefine claims[claim_count];
    if position < reserved then
      reserved := reserved - 1;
    endif;
  endif;
end;

-- Free a tracker. Its successor heads the line, and a pending retry claim
-- takes the tracker before admission can.
procedure release(t : Tracker);
var
  rank : Rank;
begin
  rank := trackers[t].rank;
  if trackers[t].has_next then
    become_head(trackers[t].next);
  endif;
  for u : Tracker do
    if trackers[u].valid & u != t then
      if trackers[u].has_pred & trackers[u].pred = t then
        trackers[u].has_pred := false;
        undefine trackers[u].pred;
      endif;
      if trackers[u].rank > rank then
        trackers[u].rank := trackers[u].rank - 1;
      endif;
    endif;
  endfor;
  if trackers[t].kind = VICTIM then
    held[trackers[t].line] := false;
  endif;
  clear_tracker(t);
  if reserved < claim_count then
    reserved := reserved + 1;
  endif;
end;

-- Link a victim into its line: directly behind a head that has started, and
-- ahead of a head that has not, which goes back to wait behind the victim.
procedure place_victim(v : Tracker);
var
  found : boolean;
  head  : Tracker;
begin
  found := false;
  for t : Tracker do
    if t != v & is_head(trackers[t]) & trackers[t].line = trackers[v].line then
      found := true;
      head  := t;
    endif;
  endfor;

  if !found then
    trackers[v].has_next := false;
    undefine trackers[v].next;
    become_head(v);
  elsif is_started(trackers[head]) & VICTIM_BEHIND_STARTED
        | !is_started(trackers[head]) & !VICTIM_AHEAD_OF_IDLE then
    trackers[v].has_next := trackers[head].has_next;
    if trackers[head].has_next then
      trackers[v].next := trackers[head].next;
    endif;
    trackers[v].phase := QUEUED;
    trackers[head].has_next := true;
    trackers[head].next     := v;
  else
    trackers[v].has_next := true;
    trackers[v].next     := head;
    trackers[head].phase := QUEUED;
    become_head(v);
  endif;
end;

-- Hazard CAM: join the tail of the line queue, or head an idle line.
procedure admit(request : Request);
var
  t        : Tracker;
  found    : boolean;
  tail     : Tracker;
  has_pred : boolean;
  pred     : Tracker;
begin
  found := false;
  for u : Tracker do
    if !found & !trackers[u].valid then
      found := true;
      t     := u;
    endif;
  endfor;
  if !found then
    error "admission with no free tracker";
  endif;

  found    := false;
  has_pred := false;
  for u : Tracker do
    if is_linked(trackers[u]) & trackers[u].line = request.line & !trackers[u].has_next then
      found := true;
      tail  := u;
    endif;
    if trackers[u].valid & request.kind != WRITEBACK & trackers[u].kind != WRITEBACK
       & trackers[u].kind != VICTIM & trackers[u].port = request.port
       & (!has_pred | trackers[u].rank > trackers[pred].rank) then
      has_pred := true;
      pred     := u;
    endif;
  endfor;

  trackers[t].valid    := true;
  trackers[t].kind     := request.kind;
  trackers[t].line     := request.line;
  if request.kind != WRITEBACK then
    trackers[t].port := request.port;
  endif;
  trackers[t].rank     := valid_count(trackers) - 1;
  trackers[t].has_next := false;
  trackers[t].has_pred := has_pred;
  if has_pred then
    trackers[t].pred := pred;
  endif;

  if found then
    trackers[tail].has_next := true;
    trackers[tail].next     := t;
    trackers[t].phase       := QUEUED;
  else
    become_head(t);
  endif;
end;

-- ============================================================================
-- Filter decision
-- ============================================================================

-- The row was read in the previous cycle and the set has been held since,
-- so the entry seen now is the row that was read. A hit has two outcomes,
-- picked by alternative: a writeback removes the last holder, or an
-- allocating op finds its bit already set and writes nothing.
procedure decide(t : Tracker; alternative : boolean; var old : TrackerTable);
var
  line    : Line;
  hit     : boolean;
  victims : TrackerCount;
  claimed : boolean;
  found   : boolean;
  v       : Tracker;
begin
  line := trackers[t].line;
  hit  := entry.valid & entry.tag = line;

  if trackers[t].kind = WRITEBACK then
    -- a miss is a stale writeback and writes nothing
    if hit then
      write_pending := true;
      if alternative then
        write_value.valid := false;
        undefine write_value.tag;
        held[line] := false;
      else
        write_value := entry;
      endif;
    endif;
    trackers[t].phase := EXTERNAL;
    return;
  endif;

  if !hit & held[line] then
    error "lookup missed while a holder still has the line";
  endif;

  if hit | !entry.valid then
    remove_claim(t);
    if !(hit & alternative) then
      write_pending     := true;
      write_value.valid := true;
      write_value.tag   := line;
    endif;
    held[line]        := true;
    trackers[t].phase := EXTERNAL;
    return;
  endif;

  -- the way holds another line: it needs a victim tracker now
  claimed := claim_position(t) < reserved;
  victims := 0;
  for u : Tracker do
    if !old[u].valid & !trackers[u].valid then
      victims := victims + 1;
    endif;
  endfor;

  if claimed | victims > reserved then
    found := false;
    for u : Tracker do
      if !found & !old[u].valid & !trackers[u].valid then
        found := true;
        v     := u;
      endif;
    endfor;
    remove_claim(t);

    trackers[v].valid    := true;
    trackers[v].kind     := VICTIM;
    trackers[v].line     := entry.tag;
    trackers[v].phase    := PLACING;
    trackers[v].rank     := valid_count(trackers) - 1;
    trackers[v].has_next := false;
    trackers[v].has_pred := false;

    write_pending     := true;
    write_value.valid := true;
    write_value.tag   := line;
    held[line]        := true;
    trackers[t].phase := EXTERNAL;
  else
    -- retry: nothing is written and the tracker claims the next release
    if claim_position(t) = claim_count then
      if claim_count = CLAIM_SLOTS then
        error "retry claim overflow";
      endif;
      claims[claim_count] := t;
      claim_count := claim_count + 1;
    endif;
    trackers[t].phase := RETRY;
  endif;
end;

-- ============================================================================
-- Clock
-- ============================================================================

-- Every step reads the table as it was at the clock edge, so nothing freed
-- or started in this cycle is seen before the next one.
procedure clock(alternative : boolean);
var
  old        : TrackerTable;
  old_write  : boolean;
  placed     : boolean;
  found      : boolean;
  pick       : Tracker;
  free       : TrackerCount;
  waiting    : boolean;
  admissible : boolean;
  chosen     : IngressCount;
begin
  old       := trackers;
  old_write := write_pending;

  -- filter write, pending write first
  if old_write then
    entry := write_value;
    write_pending := false;
    undefine write_value;
  endif;

  -- filter decide
  for t : Tracker do
    if old[t].valid & old[t].phase = READING then
      decide(t, alternative, old);
    endif;
  endfor;

  -- filter read, oldest ready head first, never while the set is busy
  if !old_write & !reading_tracker_exists(old)
     & !(CLOSE_SET_FOR_VICTIM & placing_tracker_exists(old)) then
    found := false;
    for t : Tracker do
      if ready_for_bank(old, t) & (!found | old[t].rank < old[pick].rank) then
        found := true;
        pick  := t;
      endif;
    endfor;
    if found then
      trackers[pick].phase := READING;
    endif;
  endif;

  -- victim placement takes the admission slot
  placed := false;
  for t : Tracker do
    if old[t].valid & old[t].phase = PLACING then
      place_victim(t);
      placed := true;
    endif;
  endfor;

  -- admission, oldest admissible request first
  if !placed then
    free := 0;
    for t : Tracker do
      if !old[t].valid & !trackers[t].valid then
        free := free + 1;
      endif;
    endfor;
    free := free - reserved;

    chosen  := ingress_count;
    waiting := false;
    for i : IngressIndex do
      if i < ingress_count & chosen = ingress_count then
        -- a held request keeps no place and goes to the tail once released
        if port_on_line(old, ingress[i])
           | ADMIT_IN_LINE_ORDER & older_on_line(old, i) then
          admissible := false;
        else
          switch ingress[i].kind
          case WRITEBACK:
            admissible := free > VICTIM_ONLY
                        & (!CAP_WRITEBACKS | !waiting | writeback_count(old) < WRITEBACK_LIMIT);
          else
            admissible := free > RESERVED;
            waiting    := true;
          endswitch;
        endif;
        if admissible then
          chosen := i;
        endif;
      endif;
    endfor;

    if chosen < ingress_count then
      if older_on_line(old, chosen) then
        error "a request passed an older one of its line at the ingress";
      endif;
      admit(ingress[chosen]);
      for i : IngressIndex do
        if i >= chosen & i + 1 < ingress_count then
          ingress[i] := ingress[i + 1];
        endif;
      endfor;
      ingress_count := ingress_count - 1;
      undefine ingress[ingress_count];
    endif;
  endif;

  -- heads without a filter op start once their ID predecessor has
  for t : Tracker do
    if old[t].valid & old[t].phase = HEAD & old[t].kind = NO_SNOOP
       & trackers[t].phase = HEAD & predecessor_started(old, t) then
      trackers[t].phase := EXTERNAL;
    endif;
  endfor;

  -- responses in ID order
  for t : Tracker do
    if old[t].valid & old[t].phase = RESPOND & predecessor_responded(old, t) then
      trackers[t].phase := ACK;
    endif;
  endfor;

  -- release
  for t : Tracker do
    if old[t].valid & old[t].phase = DONE then
      release(t);
    endif;
  endfor;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "idle table"
begin
  for t : Tracker do
    clear_tracker(t);
  endfor;
  undefine ingress;
  ingress_count := 0;
  entry.valid := false;
  undefine entry.tag;
  write_pending := false;
  undefine write_value;
  for l : Line do
    held[l] := false;
  endfor;
  undefine claims;
  claim_count := 0;
  reserved    := 0;
end;

-- ============================================================================
-- Rules
-- ============================================================================

ruleset alternative : boolean do
  rule "clock"
    !alternative | hit_deciding()
  ==>
  begin
    clock(alternative);
  end;
endruleset;

ruleset kind : Kind; line : Line; port : Port do
  rule "request arrives"
    ingress_count < INGRESS_SLOTS & kind != VICTIM
    & !(ONE_REQUEST_PER_PORT & port_waiting(port))
  ==>
  begin
    ingress[ingress_count].kind := kind;
    ingress[ingress_count].line := line;
    ingress[ingress_count].port := port;
    ingress_count := ingress_count + 1;
  end;
endruleset;

-- Snoops, memory and the victim's posted write finish.
ruleset t : Tracker do
  rule "outside work done"
    trackers[t].valid & trackers[t].phase = EXTERNAL
  ==>
  begin
    if trackers[t].kind = VICTIM | trackers[t].kind = WRITEBACK then
      trackers[t].phase := DONE;
    else
      trackers[t].phase := RESPOND;
    endif;
  end;

  rule "acknowledge arrives"
    trackers[t].valid & trackers[t].phase = ACK
  ==>
  begin
    trackers[t].phase := DONE;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "one active tracker per line"
  forall t : Tracker do
    forall u : Tracker do
      t != u & is_started(trackers[t]) & is_started(trackers[u])
      -> trackers[t].line != trackers[u].line
    endforall
  endforall;

invariant "a port has one request in a line queue"
  forall t : Tracker do
    forall u : Tracker do
      t != u & trackers[t].valid & trackers[u].valid
      & trackers[t].kind != VICTIM & trackers[u].kind != VICTIM
      & trackers[t].kind != WRITEBACK & trackers[u].kind != WRITEBACK
      -> trackers[t].port != trackers[u].port | trackers[t].line != trackers[u].line
    endforall
  endforall;

invariant "one line is served in admission order"
  forall t : Tracker do
    forall u : Tracker do
      t != u & is_started(trackers[u]) & trackers[t].valid
      & trackers[t].kind != VICTIM & trackers[u].kind != VICTIM
      & trackers[t].line = trackers[u].line & trackers[t].rank < trackers[u].rank
      -> is_started(trackers[t])
    endforall
  endforall;

invariant "same-ID responses in request order"
  forall t : Tracker do
    forall u : Tracker do
      t != u & has_responded(trackers[u]) & trackers[t].valid
      & trackers[t].kind != VICTIM & trackers[u].kind != VICTIM
      & trackers[t].kind != WRITEBACK & trackers[u].kind != WRITEBACK
      & trackers[t].port = trackers[u].port & trackers[t].rank < trackers[u].rank
      -> has_responded(trackers[t])
    endforall
  endforall;
