-- ============================================================================
-- sal_message.m : coherence messages on one line, three clusters
-- ============================================================================

-- ============================================================================
-- Sizes and decided rules
-- ============================================================================

const
  CLUSTER_COUNT : 3;
  -- Four requesters and one cluster issuing again behind its own request
  -- that waits for the acknowledge need five slots. Four keep the run
  -- within five minutes, and an issue waits while the queue is full.
  QUEUE_SLOTS   : 4;
  OWED_SLOTS    : 2;
  PORT_SLOTS    : 1;

  -- Setting one of these false gives the design without that rule.
  KEEP_WRITER_PRESENCE    : true;
  RELEASE_AFTER_TAKE      : true;
  CLEAN_UNIQUE_KEEPS_COPY : true;
  HOLD_UNTIL_ACK          : true;

-- ============================================================================
-- Types
-- ============================================================================

type
  Cluster    : scalarset(CLUSTER_COUNT);
  QueueIndex : 0..QUEUE_SLOTS - 1;
  QueueCount : 0..QUEUE_SLOTS;
  OwedIndex  : 0..OWED_SLOTS - 1;
  OwedCount  : 0..OWED_SLOTS;
  PortIndex  : 0..PORT_SLOTS - 1;
  PortCount  : 0..PORT_SLOTS;

  CacheState : enum {
    INVALID,
    UNIQUE_CLEAN,
    UNIQUE_DIRTY,
    SHARED_CLEAN,
    SHARED_DIRTY
  };

  Opcode : enum {
    READ_SHARED,
    READ_CLEAN,
    READ_UNIQUE,
    CLEAN_UNIQUE,
    MAKE_UNIQUE,
    WRITE_UNIQUE,
    WRITE_BACK,
    WRITE_CLEAN,
    WRITE_EVICT,
    EVICT,
    READ_ONCE
  };

  SnoopKind : enum {
    SNOOP_READ_SHARED,
    SNOOP_READ_ONCE,
    SNOOP_CLEAN_INVALID,
    SNOOP_MAKE_INVALID
  };

  ReplyKind : enum {
    REPLY_DATA,
    REPLY_DATALESS,
    REPLY_WRITE
  };

  Requester : record
    is_io   : boolean;
    cluster : Cluster;
  end;

  SnoopRequest : record
    valid : boolean;
    kind  : SnoopKind;
  end;

  SnoopResponse : record
    valid      : boolean;
    has_data   : boolean;
    pass_dirty : boolean;
    current    : boolean;
  end;

  Reply : record
    valid   : boolean;
    kind    : ReplyKind;
    granted : CacheState;
    current : boolean;
  end;

  -- A data value is kept as one bit that says whether it equals the latest
  -- write, so no version counter can wrap.
  ClusterNode : record
    state         : CacheState;
    current       : boolean;
    pending       : boolean;
    request       : Opcode;
    write_current : boolean;
    merge_current : boolean;
    snoop         : SnoopRequest;
    response      : SnoopResponse;
    reply         : Reply;
    ack           : boolean;
  end;

  IoNode : record
    pending : boolean;
    request : Opcode;
  end;

  PortWrite : record
    current   : boolean;
    to_io     : boolean;
    to_head   : boolean;
    from_head : boolean;
  end;

  FilterEntry : record
    present : array [Cluster] of boolean;
    unique  : boolean;
  end;

  HeadState : record
    looked_up      : boolean;
    op             : Opcode;
    as_read_unique : boolean;
    shared         : boolean;
    snooped        : array [Cluster] of boolean;
    deferred       : array [Cluster] of boolean;
    deferred_kind  : SnoopKind;
    has_data       : boolean;
    data_current   : boolean;
    pass_dirty     : boolean;
    memory_seen    : boolean;
    posted         : boolean;
    write_done     : boolean;
    replied        : boolean;
    acked          : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  clusters       : array [Cluster] of ClusterNode;
  io             : IoNode;
  filter         : FilterEntry;
  queue          : array [QueueIndex] of Requester;
  queue_count    : QueueCount;
  head           : HeadState;
  memory_current : boolean;
  unposted       : array [OwedIndex] of PortWrite;
  unposted_count : OwedCount;
  posted         : array [PortIndex] of PortWrite;
  posted_count   : PortCount;

-- ============================================================================
-- Helpers
-- ============================================================================

function is_dirty(state : CacheState) : boolean;
begin
  return state = UNIQUE_DIRTY | state = SHARED_DIRTY;
end;

function is_unique(state : CacheState) : boolean;
begin
  return state = UNIQUE_CLEAN | state = UNIQUE_DIRTY;
end;

function head_is_cluster(c : Cluster) : boolean;
begin
  return queue_count > 0 & !queue[0].is_io & queue[0].cluster = c;
end;

function head_is_io() : boolean;
begin
  return queue_count > 0 & queue[0].is_io;
end;

function is_read(op : Opcode) : boolean;
begin
  return op = READ_SHARED | op = READ_CLEAN | op = READ_UNIQUE | op = READ_ONCE;
end;

function head_reads() : boolean;
begin
  return is_read(head.op) | (head.op = CLEAN_UNIQUE & head.as_read_unique);
end;

function head_takes_dirty() : boolean;
begin
  return head.op = READ_SHARED | head.op = READ_UNIQUE
       | (head.op = CLEAN_UNIQUE & head.as_read_unique);
end;

function is_copy_back(op : Opcode) : boolean;
begin
  return op = WRITE_BACK | op = WRITE_CLEAN | op = WRITE_EVICT | op = EVICT;
end;

function snoops_outstanding() : boolean;
begin
  return exists c : Cluster do head.snooped[c] | head.deferred[c] endexists;
end;

function head_owes() : boolean;
begin
  return exists i : OwedIndex do i < unposted_count & unposted[i].from_head endexists;
end;

function memory_view() : boolean;
begin
  if unposted_count > 0 then
    return unposted[unposted_count - 1].current;
  elsif posted_count > 0 then
    return posted[posted_count - 1].current;
  else
    return memory_current;
  endif;
end;

function quiescent() : boolean;
begin
  return queue_count = 0 & !io.pending & unposted_count = 0 & posted_count = 0
       & forall c : Cluster do
           !clusters[c].pending & !clusters[c].snoop.valid & !clusters[c].response.valid
           & !clusters[c].reply.valid & !clusters[c].ack
         endforall;
end;

-- Requests a cluster may issue from each state.
function may_issue(state : CacheState; op : Opcode) : boolean;
begin
  switch state
  case INVALID:
    return op = READ_SHARED | op = READ_CLEAN | op = READ_UNIQUE | op = MAKE_UNIQUE
         | op = WRITE_UNIQUE;
  case SHARED_CLEAN:
    return op = CLEAN_UNIQUE | op = MAKE_UNIQUE | op = WRITE_UNIQUE | op = EVICT;
  case SHARED_DIRTY:
    return op = CLEAN_UNIQUE | op = WRITE_BACK | op = WRITE_CLEAN;
  case UNIQUE_CLEAN:
    return op = WRITE_EVICT | op = EVICT;
  case UNIQUE_DIRTY:
    return op = WRITE_BACK | op = WRITE_CLEAN;
  endswitch;
end;

-- Legal snoop answers. A dirty holder always returns data, except on
-- MakeInvalid. A cluster with a CleanUnique outstanding keeps its copy on
-- every snoop that does not invalidate.
function legal_answer(kind : SnoopKind; state : CacheState; keep_copy : boolean;
                      next : CacheState; data : boolean; pass : boolean) : boolean;
var
  dirty : boolean;
begin
  dirty := is_dirty(state);

  if pass & (!data | !dirty) then
    return false;
  endif;
  if state = INVALID then
    return next = INVALID & !data;
  endif;
  if dirty & kind != SNOOP_MAKE_INVALID & !data then
    return false;
  endif;
  if keep_copy & (kind = SNOOP_READ_SHARED | kind = SNOOP_READ_ONCE) & next = INVALID then
    return false;
  endif;

  switch kind
  case SNOOP_MAKE_INVALID:
    return next = INVALID & !data;
  case SNOOP_CLEAN_INVALID:
    return next = INVALID & (pass = dirty);
  case SNOOP_READ_SHARED:
    if pass then
      return next = SHARED_CLEAN | next = INVALID;
    elsif dirty then
      return next = SHARED_DIRTY;
    else
      return next = SHARED_CLEAN | next = INVALID;
    endif;
  case SNOOP_READ_ONCE:
    if pass then
      return next = SHARED_CLEAN | next = INVALID;
    elsif dirty then
      return next = state | next = SHARED_DIRTY;
    else
      return next = state | next = SHARED_CLEAN | next = INVALID;
    endif;
  endswitch;
end;

-- ============================================================================
-- Actions
-- ============================================================================

-- A new latest value is written and every other copy becomes old. A holder
-- may keep a unique copy across a ReadOnce snoop and store at once, so a
-- ReadOnce only has to return a value that was latest at some moment after
-- its lookup. Its data in flight is left alone and memory is remembered.
procedure age_all_copies();
var
  read_once : boolean;
begin
  read_once := queue_count > 0 & head.looked_up & head.op = READ_ONCE;
  if read_once & memory_view() then
    head.memory_seen := true;
  endif;

  for c : Cluster do
    alias node : clusters[c] do
      if node.state != INVALID then
        node.current := false;
      endif;
      if node.pending & (node.request = WRITE_BACK | node.request = WRITE_CLEAN) then
        node.write_current := false;
      endif;
      if node.response.valid & node.response.has_data & !read_once then
        node.response.current := false;
      endif;
      if node.reply.valid & node.reply.kind = REPLY_DATA then
        node.reply.current := false;
      endif;
    endalias;
  endfor;

  memory_current := false;
  for i : OwedIndex do
    if i < unposted_count then
      unposted[i].current := false;
    endif;
  endfor;
  for i : PortIndex do
    if i < posted_count then
      posted[i].current := false;
    endif;
  endfor;

  if queue_count > 0 & head.looked_up & head.has_data & !read_once then
    head.data_current := false;
  endif;
end;

procedure owe_write(current : boolean; to_io : boolean; to_head : boolean);
begin
  if unposted_count = OWED_SLOTS then
    error "write owed with the port input full";
  endif;
  unposted[unposted_count].current   := current;
  unposted[unposted_count].to_io     := to_io;
  unposted[unposted_count].to_head   := to_head;
  unposted[unposted_count].from_head := true;
  unposted_count := unposted_count + 1;
end;

procedure clear_head();
begin
  head.looked_up := false;
  undefine head.op;
  undefine head.as_read_unique;
  undefine head.shared;
  for c : Cluster do
    head.snooped[c]  := false;
    head.deferred[c] := false;
  endfor;
  undefine head.deferred_kind;
  undefine head.has_data;
  undefine head.data_current;
  undefine head.pass_dirty;
  undefine head.memory_seen;
  undefine head.posted;
  undefine head.write_done;
  undefine head.replied;
  undefine head.acked;
end;

procedure enqueue(entry : Requester);
begin
  if queue_count = QUEUE_SLOTS then
    error "line queue overflow";
  endif;
  queue[queue_count] := entry;
  queue_count := queue_count + 1;
end;

procedure send_snoop(c : Cluster; kind : SnoopKind);
begin
  if clusters[c].snoop.valid then
    error "snoop channel overflow";
  endif;
  clusters[c].snoop.valid := true;
  clusters[c].snoop.kind  := kind;
  head.snooped[c] := true;
end;

-- Filter lookup and update of the head request. The decision is taken from
-- the request and the entry alone. When one_holder is set, the holders are
-- left deferred and snoop_one sends the first snoop.
procedure lookup(one_holder : boolean);
var
  op        : Opcode;
  is_io     : boolean;
  requester : Cluster;
  targets   : array [Cluster] of boolean;
  others    : boolean;
  own_bit   : boolean;
  kind      : SnoopKind;
begin
  is_io := queue[0].is_io;
  if is_io then
    op := io.request;
    own_bit := false;
  else
    requester := queue[0].cluster;
    op := clusters[requester].request;
    own_bit := filter.present[requester];
  endif;

  for c : Cluster do
    targets[c] := filter.present[c] & (is_io | c != requester);
  endfor;
  others := exists c : Cluster do targets[c] endexists;

  head.looked_up      := true;
  head.op             := op;
  head.as_read_unique := op = CLEAN_UNIQUE & !own_bit;
  head.shared         := others;
  head.has_data       := false;
  head.pass_dirty     := false;
  head.memory_seen    := false;
  head.posted         := false;
  head.write_done     := false;
  head.replied        := false;
  head.acked          := false;

  -- snoop kind
  switch op
  case READ_SHARED, READ_CLEAN:
    kind := SNOOP_READ_SHARED;
  case READ_ONCE:
    kind := SNOOP_READ_ONCE;
  case MAKE_UNIQUE:
    kind := SNOOP_MAKE_INVALID;
  else
    kind := SNOOP_CLEAN_INVALID;
  endswitch;

  -- snoops
  if !is_copy_back(op) then
    if one_holder then
      for c : Cluster do
        head.deferred[c] := targets[c];
      endfor;
      head.deferred_kind := kind;
    else
      for c : Cluster do
        if targets[c] then
          send_snoop(c, kind);
        endif;
      endfor;
    endif;
  endif;

  -- entry update
  switch op
  case READ_SHARED, READ_CLEAN:
    filter.present[requester] := true;
    filter.unique := !others;
  case READ_UNIQUE, CLEAN_UNIQUE, MAKE_UNIQUE:
    for c : Cluster do
      filter.present[c] := c = requester;
    endfor;
    filter.unique := true;
  case WRITE_UNIQUE:
    for c : Cluster do
      if is_io | !KEEP_WRITER_PRESENCE | c != requester then
        filter.present[c] := false;
      endif;
    endfor;
    filter.unique := false;
  case WRITE_BACK, WRITE_EVICT, EVICT:
    filter.present[requester] := false;
    if !exists c : Cluster do filter.present[c] endexists then
      filter.unique := false;
    endif;
  endswitch;

  -- writeback race: a clear bit means an invalidating snoop took the line
  if is_copy_back(op) then
    if own_bit & (op = WRITE_BACK | op = WRITE_CLEAN) then
      owe_write(clusters[requester].write_current, false, true);
    else
      head.write_done := true;
    endif;
  endif;
end;

procedure snoop_one(pick : Cluster);
begin
  head.deferred[pick] := false;
  send_snoop(pick, head.deferred_kind);
end;

procedure release_head();
begin
  for i : QueueIndex do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
  for i : OwedIndex do
    if i < unposted_count then
      unposted[i].from_head := false;
    endif;
  endfor;
  clear_head();
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate "idle line"
begin
  for c : Cluster do
    clusters[c].state   := INVALID;
    undefine clusters[c].current;
    clusters[c].pending := false;
    undefine clusters[c].request;
    undefine clusters[c].write_current;
    undefine clusters[c].merge_current;
    clusters[c].snoop.valid := false;
    undefine clusters[c].snoop.kind;
    clusters[c].response.valid := false;
    undefine clusters[c].response.has_data;
    undefine clusters[c].response.pass_dirty;
    undefine clusters[c].response.current;
    clusters[c].reply.valid := false;
    undefine clusters[c].reply.kind;
    undefine clusters[c].reply.granted;
    undefine clusters[c].reply.current;
    clusters[c].ack := false;
    filter.present[c] := false;
  endfor;
  filter.unique := false;

  io.pending := false;
  undefine io.request;

  undefine queue;
  queue_count := 0;
  clear_head();

  memory_current := true;
  undefine unposted;
  unposted_count := 0;
  undefine posted;
  posted_count := 0;
end;

-- ============================================================================
-- Cluster caches
-- ============================================================================

ruleset c : Cluster; op : Opcode do
  rule "cluster issues request"
    !clusters[c].pending & may_issue(clusters[c].state, op)
    & queue_count < QUEUE_SLOTS
  ==>
  var
    entry : Requester;
  begin
    clusters[c].pending := true;
    clusters[c].request := op;
    if op = WRITE_BACK | op = WRITE_CLEAN then
      clusters[c].write_current := clusters[c].current;
    endif;
    entry.is_io   := false;
    entry.cluster := c;
    enqueue(entry);
  end;
endruleset;

ruleset c : Cluster do
  rule "cluster stores"
    !clusters[c].pending & is_unique(clusters[c].state)
  ==>
  begin
    age_all_copies();
    clusters[c].state   := UNIQUE_DIRTY;
    clusters[c].current := true;
  end;

endruleset;

ruleset c : Cluster; next : CacheState; data : boolean; pass : boolean do
  rule "cluster answers snoop"
    clusters[c].snoop.valid & !clusters[c].response.valid
    & legal_answer(clusters[c].snoop.kind, clusters[c].state,
                   CLEAN_UNIQUE_KEEPS_COPY & clusters[c].pending
                   & clusters[c].request = CLEAN_UNIQUE,
                   next, data, pass)
  ==>
  begin
    alias node : clusters[c] do
      node.response.valid      := true;
      node.response.has_data   := data;
      node.response.pass_dirty := pass;
      if data then
        node.response.current := node.current;
      else
        undefine node.response.current;
      endif;
      node.state := next;
      if next = INVALID then
        undefine node.current;
      endif;
      node.snoop.valid := false;
      undefine node.snoop.kind;
    endalias;
  end;
endruleset;

ruleset c : Cluster do
  rule "cluster takes reply"
    clusters[c].reply.valid & !clusters[c].ack
  ==>
  begin
    alias node : clusters[c] do
      if !node.pending then
        error "reply with no request outstanding";
      endif;

      switch node.reply.kind
      case REPLY_DATA:
        if !(is_read(node.request) | node.request = CLEAN_UNIQUE) then
          error "data reply to a request that takes none";
        endif;
        if node.state != INVALID then
          error "data reply to a cluster that holds the line";
        endif;
        if !node.reply.current then
          error "read returned an old value";
        endif;
        node.state   := node.reply.granted;
        node.current := true;

      case REPLY_DATALESS:
        switch node.request
        case CLEAN_UNIQUE:
          switch node.state
          case SHARED_CLEAN:
            node.state := UNIQUE_CLEAN;
          case SHARED_DIRTY:
            node.state := UNIQUE_DIRTY;
          else
            error "dataless CleanUnique reply to a cluster without a copy";
          endswitch;
        case MAKE_UNIQUE:
          -- the whole line is written at once
          age_all_copies();
          node.state   := UNIQUE_DIRTY;
          node.current := true;
        else
          error "dataless reply to a request that needs data or B";
        endswitch;

      case REPLY_WRITE:
        switch node.request
        case WRITE_BACK, WRITE_EVICT, EVICT:
          node.state := INVALID;
          undefine node.current;
        case WRITE_CLEAN:
          if node.state = UNIQUE_DIRTY then
            node.state := UNIQUE_CLEAN;
          elsif node.state = SHARED_DIRTY then
            node.state := SHARED_CLEAN;
          endif;
        case WRITE_UNIQUE:
          if node.state != INVALID then
            node.current := node.merge_current;
          endif;
        else
          error "B reply to a read";
        endswitch;
      endswitch;

      node.pending := false;
      undefine node.request;
      undefine node.write_current;
      undefine node.merge_current;
      node.reply.valid := false;
      undefine node.reply.kind;
      undefine node.reply.granted;
      undefine node.reply.current;
      node.ack := true;
    endalias;
  end;
endruleset;

-- ============================================================================
-- I/O requester
-- ============================================================================

ruleset op : Opcode do
  rule "io issues request"
    !io.pending & (op = READ_ONCE | op = WRITE_UNIQUE)
    & queue_count < QUEUE_SLOTS
  ==>
  var
    entry : Requester;
  begin
    io.pending := true;
    io.request := op;
    entry.is_io := true;
    undefine entry.cluster;
    enqueue(entry);
  end;
endruleset;

-- ============================================================================
-- Home: lookup and snoop collection
-- ============================================================================

-- The rotating pointer that picks one holder is left free.
rule "home looks up"
  queue_count > 0 & !head.looked_up
  & !((head_is_io() & io.request = READ_ONCE
       | !head_is_io() & (clusters[queue[0].cluster].request = READ_SHARED
                          | clusters[queue[0].cluster].request = READ_CLEAN))
      & !filter.unique
      & exists c : Cluster do
          filter.present[c] & (head_is_io() | c != queue[0].cluster)
        endexists)
==>
begin
  lookup(false);
end;

ruleset pick : Cluster do
  rule "home looks up and snoops one holder"
    queue_count > 0 & !head.looked_up
    & (head_is_io() & io.request = READ_ONCE
       | !head_is_io() & (clusters[queue[0].cluster].request = READ_SHARED
                          | clusters[queue[0].cluster].request = READ_CLEAN))
    & !filter.unique
    & filter.present[pick] & (head_is_io() | pick != queue[0].cluster)
  ==>
  begin
    lookup(true);
    snoop_one(pick);
  end;
endruleset;

ruleset c : Cluster do
  rule "home takes snoop response"
    clusters[c].response.valid
  ==>
  begin
    alias response : clusters[c].response do
      if queue_count = 0 | !head.looked_up | !head.snooped[c] then
        error "snoop response with no snoop outstanding";
      endif;
      head.snooped[c] := false;

      if response.has_data then
        switch head.op
        case MAKE_UNIQUE:
          error "data on a MakeInvalid snoop";
        case WRITE_UNIQUE:
          -- merge base for the W data
          if !head.has_data then
            head.has_data     := true;
            head.data_current := response.current;
          endif;
        case CLEAN_UNIQUE:
          if head.as_read_unique & !head.has_data then
            head.has_data     := true;
            head.data_current := response.current;
            head.pass_dirty   := response.pass_dirty;
          elsif response.pass_dirty then
            owe_write(response.current, false, false);
          endif;
        else
          if !head.has_data then
            head.has_data     := true;
            head.data_current := response.current;
            if response.pass_dirty then
              if head_takes_dirty() then
                head.pass_dirty := true;
              else
                owe_write(response.current, false, false);
              endif;
            endif;
          elsif response.pass_dirty then
            owe_write(response.current, false, false);
          endif;
        endswitch;
      endif;

      response.valid := false;
      undefine response.has_data;
      undefine response.pass_dirty;
      undefine response.current;
    endalias;

    -- the other holders are snooped when the picked one had no data
    if !exists d : Cluster do head.snooped[d] endexists
       & exists d : Cluster do head.deferred[d] endexists then
      if head.has_data then
        for d : Cluster do
          head.deferred[d] := false;
        endfor;
      else
        for d : Cluster do
          if head.deferred[d] then
            head.deferred[d] := false;
            send_snoop(d, head.deferred_kind);
          endif;
        endfor;
      endif;
      undefine head.deferred_kind;
    endif;
  end;
endruleset;

-- ============================================================================
-- Home: memory and write data
-- ============================================================================

-- The port orders a read behind every write it has taken for the line.
rule "home reads memory"
  queue_count > 0 & head.looked_up & !snoops_outstanding()
  & head_reads() & !head.has_data & posted_count = 0
==>
begin
  head.has_data     := true;
  head.data_current := memory_current | head.op = READ_ONCE & head.memory_seen;
end;

rule "home posts write data"
  queue_count > 0 & head.looked_up & !snoops_outstanding()
  & head.op = WRITE_UNIQUE & !head.posted
==>
var
  result : boolean;
begin
  -- merge base is the snooped line, or memory once earlier writes land
  if head.has_data then
    result := head.data_current;
  else
    result := memory_view();
  endif;

  if !head_is_io() then
    alias node : clusters[queue[0].cluster] do
      if node.state != INVALID then
        node.merge_current := node.current;
      endif;
    endalias;
  endif;

  age_all_copies();
  owe_write(result, head_is_io(), !head_is_io());
  head.posted := true;
  if head_is_io() then
    head.replied := true;
  endif;
end;

rule "port takes write"
  unposted_count > 0 & posted_count < PORT_SLOTS
==>
begin
  posted[posted_count] := unposted[0];
  posted[posted_count].from_head := false;
  posted_count := posted_count + 1;
  for i : OwedIndex do
    if i + 1 < unposted_count then
      unposted[i] := unposted[i + 1];
    endif;
  endfor;
  unposted_count := unposted_count - 1;
  undefine unposted[unposted_count];
end;

rule "memory completes write"
  posted_count > 0
==>
begin
  memory_current := posted[0].current;
  if posted[0].to_io then
    if !io.pending | io.request != WRITE_UNIQUE then
      error "memory B for an I/O write that is not outstanding";
    endif;
    io.pending := false;
    undefine io.request;
  endif;
  if posted[0].to_head then
    if queue_count = 0 | !head.looked_up then
      error "memory B for a head that has gone";
    endif;
    head.write_done := true;
  endif;
  for i : PortIndex do
    if i + 1 < posted_count then
      posted[i] := posted[i + 1];
    endif;
  endfor;
  posted_count := posted_count - 1;
  undefine posted[posted_count];
end;

-- ============================================================================
-- Home: responses, acknowledges and release
-- ============================================================================

rule "home replies"
  queue_count > 0 & head.looked_up & !head.replied & !snoops_outstanding()
  & (head_reads() & head.has_data
     | head.op = CLEAN_UNIQUE & !head.as_read_unique & !head_owes()
     | head.op = MAKE_UNIQUE
     | is_copy_back(head.op) & head.write_done
     | head.op = WRITE_UNIQUE & !head_is_io() & head.posted & head.write_done)
==>
var
  granted : CacheState;
begin
  head.replied := true;

  if head_is_io() then
    -- R handshake at the port
    if !head.data_current then
      error "ReadOnce returned an old value";
    endif;
    io.pending := false;
    undefine io.request;
    if !RELEASE_AFTER_TAKE | !head_owes() then
      release_head();
    endif;
  else
    alias reply : clusters[queue[0].cluster].reply do
      if reply.valid then
        error "reply channel overflow";
      endif;
      reply.valid := true;
      if head_reads() then
        switch head.op
        case READ_SHARED:
          if head.shared then
            granted := head.pass_dirty ? SHARED_DIRTY : SHARED_CLEAN;
          else
            granted := head.pass_dirty ? UNIQUE_DIRTY : UNIQUE_CLEAN;
          endif;
        case READ_CLEAN:
          granted := head.shared ? SHARED_CLEAN : UNIQUE_CLEAN;
        else
          granted := head.pass_dirty ? UNIQUE_DIRTY : UNIQUE_CLEAN;
        endswitch;
        reply.kind    := REPLY_DATA;
        reply.granted := granted;
        reply.current := head.data_current;
      elsif head.op = CLEAN_UNIQUE | head.op = MAKE_UNIQUE then
        reply.kind := REPLY_DATALESS;
      else
        reply.kind := REPLY_WRITE;
      endif;
    endalias;
  endif;
end;

ruleset c : Cluster do
  rule "home takes acknowledge"
    clusters[c].ack
  ==>
  begin
    clusters[c].ack := false;
    if HOLD_UNTIL_ACK then
      if !head_is_cluster(c) | !head.looked_up | !head.replied | head.acked then
        error "acknowledge with nothing outstanding";
      endif;
      head.acked := true;
      if !RELEASE_AFTER_TAKE | !head_owes() then
        release_head();
      endif;
    endif;
  end;
endruleset;

-- A head that owes a posted write keeps the line until the port has taken
-- it, so a later read of the line is ordered behind the write.
rule "home releases line"
  queue_count > 0 & head.looked_up & head.replied
  & (head_is_io() | head.acked | !HOLD_UNTIL_ACK)
  & (!RELEASE_AFTER_TAKE | !head_owes())
==>
begin
  release_head();
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "at most one dirty owner"
  forall c : Cluster do
    forall d : Cluster do
      c != d -> !(is_dirty(clusters[c].state) & is_dirty(clusters[d].state))
    endforall
  endforall;

invariant "a unique copy is the only copy"
  forall c : Cluster do
    is_unique(clusters[c].state)
    -> forall d : Cluster do d != c -> clusters[d].state = INVALID endforall
  endforall;

-- A bit is cleared at lookup, before the copy goes. The copy may stay only
-- while the invalidating snoop is in the cluster's queue, or until the B of
-- the cluster's own WriteBack, WriteEvict or Evict.
invariant "presence bits cover every copy"
  forall c : Cluster do
    clusters[c].state != INVALID
    -> filter.present[c]
       | clusters[c].snoop.valid
         & (clusters[c].snoop.kind = SNOOP_CLEAN_INVALID
            | clusters[c].snoop.kind = SNOOP_MAKE_INVALID)
       | head_is_cluster(c) & head.looked_up
         & (head.op = WRITE_BACK | head.op = WRITE_EVICT | head.op = EVICT)
  endforall;

invariant "unique hint marks exactly one holder"
  filter.unique
  -> exists c : Cluster do
       filter.present[c]
       & forall d : Cluster do d != c -> !filter.present[d] endforall
     endexists;

-- The only old copy allowed is the writer's own, between the post of its
-- WriteUnique and the B that merges the write into it.
invariant "every copy holds the latest value"
  forall c : Cluster do
    clusters[c].state != INVALID
    -> clusters[c].current
       | head_is_cluster(c) & head.looked_up & head.posted & head.op = WRITE_UNIQUE
  endforall;

invariant "dirty data is never lost"
  quiescent()
  & (forall c : Cluster do !is_dirty(clusters[c].state) endforall)
  -> memory_current;

