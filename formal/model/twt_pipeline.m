-- SIZES
const
  TABLE_SIZE  : 2;
  TAG_COUNT   : 3;
  REPLY_DEPTH : 2;
  MARK_DEPTH  : 2;
  ID_COUNT    : 3;     -- ghost names of receive marks

  BYPASS      : true;  -- the forwarding that the proposed rule asks for

type
  tag_t   : 0..TAG_COUNT-1;
  slot_t  : 0..TABLE_SIZE-1;
  id_t    : 0..ID_COUNT-1;
  reply_i : 0..REPLY_DEPTH-1;
  mark_i  : 0..MARK_DEPTH-1;

  entry_t : record
    valid    : boolean;
    answered : boolean;
    tag      : tag_t;      -- also names the exchange whose t1 it holds
  end;

  mark_t : record
    window : tag_t;        -- the reply tag whose window holds the mark
    waited : boolean;
    id     : id_t;         -- ghost
  end;

  -- read stage to write stage
  stage_t : record
    valid   : boolean;
    tag     : tag_t;
    pass    : boolean;     -- checks 3 and 4 passed
    found   : 0..MARK_DEPTH;
    index   : mark_i;      -- where the mark was found
    id      : id_t;        -- ghost: which mark that was
    t1      : tag_t;       -- t1 when read in the read stage
  end;

var
  next_tag    : tag_t;
  table       : array [slot_t] of entry_t;
  replies     : array [reply_i] of tag_t;
  reply_count : 0..REPLY_DEPTH;
  marks       : array [mark_i] of mark_t;
  mark_count  : 0..MARK_DEPTH;
  stage       : stage_t;
  used        : array [slot_t] of boolean; -- ghost: the entry's exchange passed

-- the mark at i is removed by the write stage of this cycle
-- (by its place in the queue, or by name with the bypass)
function consumed(i : mark_i) : boolean;
begin
  if !(stage.valid & stage.pass & stage.found = 1) then return false; end;
  if BYPASS then return marks[i].id = stage.id; end;
  return stage.index = i;
end;

-- with the bypass, a tick spares the mark that the read stage has taken
function taken(read : stage_t; i : mark_i) : boolean;
begin
  return BYPASS & read.valid & read.pass & read.found = 1 & marks[i].id = read.id;
end;

-- one clock cycle with its inputs: the read stage takes the head reply,
-- the write stage finishes the decision read in the cycle before
ruleset decide : boolean; write_mark : boolean; mark_in : boolean;
        window : tag_t; tick : boolean; reply_in : boolean; reply_tag : tag_t do
rule "cycle"
  (!write_mark | !tick) & (mark_in | window = 0) & (reply_in | reply_tag = 0)
  & (!decide | reply_count > 0)
==>
var s : slot_t;
var n : 0..MARK_DEPTH;
var read : stage_t;
var answered : boolean;
var k : 0..ID_COUNT;
begin
  -- READ STAGE, against the state at the start of the cycle
  read.valid := false;
  undefine read.tag;
  undefine read.pass;
  undefine read.found;
  undefine read.index;
  undefine read.id;
  undefine read.t1;
  if decide & reply_count > 0 then
    read.valid := true;
    read.tag := replies[0];
    s := replies[0] % TABLE_SIZE;
    answered := table[s].answered;
    if BYPASS & stage.valid & stage.pass & stage.tag % TABLE_SIZE = s then
      answered := true;
    end;
    read.pass := table[s].valid & table[s].tag = replies[0] & !answered;
    read.found := 0;
    for i : mark_i do
      if i < mark_count & marks[i].window = replies[0] then
        if !(BYPASS & consumed(i)) then
          read.found := read.found + 1;
          read.index := i;
          read.id := marks[i].id;
        end;
      end;
    end;
    if table[s].valid then read.t1 := table[s].tag; end;
    for i : reply_i do
      if i + 1 < reply_count then replies[i] := replies[i + 1]; end;
    end;
    undefine replies[REPLY_DEPTH - 1];
    reply_count := reply_count - 1;
  end;

  -- WRITE STAGE
  if stage.valid & stage.pass then
    s := stage.tag % TABLE_SIZE;
    assert !used[s] "two replies to one exchange passed checks 3 and 4";
    used[s] := true;
    table[s].answered := true;
    if stage.found = 1 then
      -- the mark read must still be there: the one before may have taken it
      assert exists i : mark_i do i < mark_count & marks[i].id = stage.id end
        "a receive mark paired twice";
      assert BYPASS | (stage.index < mark_count & marks[stage.index].id = stage.id)
        "the write stage removed another mark";
      if BYPASS then
        assert stage.t1 = stage.tag "t1 of another exchange";
      else
        assert table[s].tag = stage.tag "t1 of another exchange";
      end;
    end;
  end;

  -- MARK QUEUE: removal, tick, arrival
  n := 0;
  for i : mark_i do
    if i < mark_count then
      if !consumed(i) & !(tick & marks[i].waited & !taken(read, i)) then
        marks[n] := marks[i];
        if tick then marks[n].waited := true; end;
        n := n + 1;
      end;
    end;
  end;
  for i : mark_i do
    if i >= n then undefine marks[i]; end;
  end;
  mark_count := n;
  if mark_in & mark_count < MARK_DEPTH then
    marks[mark_count].window := window;
    marks[mark_count].waited := false;
    -- the lowest name that no mark in the queue or stage holds
    k := ID_COUNT;
    for i : id_t do
      if k = ID_COUNT
         & !(exists m : mark_i do m < mark_count & marks[m].id = i end)
         & !(read.valid & read.found = 1 & read.id = i) then
        k := i;
      end;
    end;
    marks[mark_count].id := k;
    mark_count := mark_count + 1;
  end;

  -- OUR MARK writes its entry
  if write_mark then
    s := next_tag % TABLE_SIZE;
    table[s].valid := true;
    table[s].answered := false;
    table[s].tag := next_tag;
    used[s] := false;
    next_tag := (next_tag + 1) % TAG_COUNT;
  end;

  -- REPLY QUEUE
  if reply_in & reply_count < REPLY_DEPTH then
    replies[reply_count] := reply_tag;
    reply_count := reply_count + 1;
  end;

  stage := read;
end;
end;

startstate
begin
  next_tag := 0;
  for s : slot_t do
    undefine table[s];
    table[s].valid := false;
    table[s].answered := false;
    used[s] := false;
  end;
  undefine replies;
  reply_count := 0;
  undefine marks;
  mark_count := 0;
  undefine stage;
  stage.valid := false;
end;
