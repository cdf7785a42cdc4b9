-- Step generations are held as the number of steps since a record was
-- taken, modulo their range, and our generation as a flag that no change
-- came since, so that no state holds an absolute generation. The exchange
-- of a receive mark and of a station job follows from their ages.

-- SIZES
const
  TABLE_SIZE   : 2;     -- outstanding table entries
  TAG_COUNT    : 4;     -- 2-bit tags
  INTERVAL     : 4;     -- time units per epoch
  ROUND_TRIP   : 2;     -- station mark seen on our side, units after our mark
  WIN_BEFORE   : 1;
  WIN_AFTER    : 1;
  LAG_MAX      : 1;     -- receive mark delivered within, units
  AGE_CAP      : 6;     -- ages saturate here
  REPLY_DEPTH  : 2;
  MARK_DEPTH   : 4;
  PATH_DEPTH   : 2;     -- receive marks in the timestamp path
  STEP_COUNT   : 4;
  LINK_TIMEOUT : 2;
  RTT_GATE     : 0;     -- RTT offsets in units
  QUIET_TICKS  : 4;     -- ticks after the faults stop before a loss is an error
  UP_TICKS     : 7;     -- ticks after the faults stop before the link is up

  -- checking options
  LATE_IN_A_ROW   : false; -- a late reply may follow a late reply
  FORGET_EXCHANGE : true;  -- the link-up rule forgets an old exchange
  WITH_FAULTS     : true;

-- TYPES
type
  tag_t    : 0..TAG_COUNT-1;
  slot_t   : 0..TABLE_SIZE-1;
  phase_t  : 0..INTERVAL-1;
  age_t    : 0..AGE_CAP;
  step_t   : 0..STEP_COUNT-1;
  rtt_t    : -16..31;       -- 31 stands for the RTT of a noise mark
  reply_i  : 0..REPLY_DEPTH-1;
  mark_i   : 0..MARK_DEPTH-1;
  path_i   : 0..PATH_DEPTH-1;
  job_i    : 0..1;
  quiet_t  : 0..UP_TICKS;
  timeout_t: 0..LINK_TIMEOUT;

  entry_t : record
    valid    : boolean;
    answered : boolean;
    tag      : tag_t;
    gen_same : boolean;  -- no change of our generation since the mark
    slewing  : boolean;
  end;

  -- receive mark, in the timestamp path or in the port's queue
  mark_t : record
    age    : age_t;
    step   : step_t;
    waited : boolean;    -- was waiting at the previous tick
    noise  : boolean;    -- ghost: no exchange sent it
    gen_same : boolean;  -- ghost: no change of our generation since timed
  end;

  reply_t : record
    tag      : tag_t;
    age      : age_t;    -- since T_sof
    step     : step_t;   -- step generation of T_sof
    stepped  : boolean;
    clean    : boolean;  -- ghost: first copy, on time
  end;

  -- the station's work on one exchange
  job_t : record
    live       : boolean;
    mark_done  : boolean;
    mark_late  : boolean;
    copies     : 0..1;
    late       : boolean;   -- the reply comes one interval late
    stepped    : boolean;
    clean      : boolean;
  end;

-- STATE
var
  phase     : phase_t;
  epoch     : tag_t;          -- ghost epoch number
  slewing   : boolean;
  fault_used : boolean;       -- one fault or host action per interval
  enabled   : boolean;

  table      : array [slot_t] of entry_t;

  path       : array [path_i] of mark_t;
  path_count : 0..PATH_DEPTH;

  marks      : array [mark_i] of mark_t;
  mark_count : 0..MARK_DEPTH;

  rx_active   : boolean;
  rx_corrupt  : boolean;
  rx_reply    : reply_t;
  replies     : array [reply_i] of reply_t;
  reply_count : 0..REPLY_DEPTH;

  jobs       : array [job_i] of job_t;
  last_late  : boolean;       -- the last exchange's first reply came late

  link_up        : boolean;
  prev_valid     : boolean;   -- the last exchange, for the link-up rule
  prev_tag       : tag_t;
  prev_rtt       : rtt_t;     -- NOISE_RTT agrees with no other
  accepted_rtt   : rtt_t;     -- last accepted RTT, for the outlier gate
  timeout        : timeout_t;
  accepted_tick  : boolean;

  stopped    : boolean;       -- ghost: no fault from here on
  quiet      : quiet_t;       -- ghost: ticks since faults stopped

-- HELPERS
-- a step generation a is one ahead of b (both held as changes since)
function later(a : step_t; b : step_t) : boolean;
begin
  return (b - a + STEP_COUNT) % STEP_COUNT = 1;
end;

function rtt_agree(a : rtt_t; b : rtt_t) : boolean;
begin
  if a = 31 | b = 31 then return false; end;
  if a >= b then return a - b <= RTT_GATE; else return b - a <= RTT_GATE; end;
end;

function inc_age(a : age_t) : age_t;
begin
  if a = AGE_CAP then return AGE_CAP; else return a + 1; end;
end;

-- job j serves the exchange of this epoch or of the one before
function job_ex(j : job_i) : tag_t;
begin
  if epoch % 2 = j then return epoch; else return (epoch + TAG_COUNT - 1) % TAG_COUNT; end;
end;

function job_age(j : job_i) : 0..31;
begin
  return ((epoch - job_ex(j) + TAG_COUNT) % TAG_COUNT) * INTERVAL + phase;
end;

-- exchange whose interval a genuine receive mark was timed in
function mark_ex(m : mark_t) : tag_t;
var back : 0..7;
begin
  back := 0;
  if m.age > phase then back := (m.age - phase + INTERVAL - 1) / INTERVAL; end;
  return (epoch + TAG_COUNT - back) % TAG_COUNT;
end;

-- units from the mark of tag t to now
function entry_age(t : tag_t) : 0..31;
begin
  return ((epoch - t + TAG_COUNT) % TAG_COUNT) * INTERVAL + phase;
end;

procedure disturb();
begin
  quiet := 0;
end;

function faults_on() : boolean;
begin
  return WITH_FAULTS & !stopped;
end;

procedure clear_entry(s : slot_t);
begin
  undefine table[s];
  table[s].valid := false;
end;

procedure drop_path_head();
begin
  for k : path_i do
    if k < PATH_DEPTH - 1 then path[k] := path[k + 1]; end;
  end;
  undefine path[PATH_DEPTH - 1];
  path_count := path_count - 1;
end;

procedure pop_reply();
begin
  for k : reply_i do
    if k < REPLY_DEPTH - 1 then replies[k] := replies[k + 1]; end;
  end;
  undefine replies[REPLY_DEPTH - 1];
  reply_count := reply_count - 1;
end;

procedure link_down();
begin
  link_up := false;
  prev_valid := false;
  undefine prev_tag;
  undefine prev_rtt;
  undefine accepted_rtt;
  timeout := 0;
end;

procedure end_rx();
begin
  rx_active := false;
  undefine rx_corrupt;
  undefine rx_reply;
end;

procedure clear_port();
begin
  for s : slot_t do clear_entry(s); end;
  undefine marks;
  mark_count := 0;
  undefine replies;
  reply_count := 0;
  end_rx();
  link_down();
end;

-- GENERATION CHANGES
procedure our_generation();
begin
  for s : slot_t do
    if table[s].valid then table[s].gen_same := false; end;
  end;
  for k : path_i do
    if k < path_count then path[k].gen_same := false; end;
  end;
  for k : mark_i do
    if k < mark_count then marks[k].gen_same := false; end;
  end;
  disturb();
end;

procedure step_generation();
begin
  for k : path_i do
    if k < path_count then path[k].step := (path[k].step + 1) % STEP_COUNT; end;
  end;
  for k : mark_i do
    if k < mark_count then marks[k].step := (marks[k].step + 1) % STEP_COUNT; end;
  end;
  for k : reply_i do
    if k < reply_count then replies[k].step := (replies[k].step + 1) % STEP_COUNT; end;
  end;
  if rx_active then rx_reply.step := (rx_reply.step + 1) % STEP_COUNT; end;
end;

-- TIMING
-- The delivery bound stands at the oldest receive mark still in the
-- timestamp path, or at the present time when the path is empty. The
-- pipeline latency behind the present is below one unit and left out.
function head_due() : boolean;
var bound_step : step_t;
var bound_lag : age_t;
begin
  if reply_count = 0 then return false; end;
  bound_step := 0;
  bound_lag := 0;
  if path_count > 0 then
    bound_step := path[0].step;
    bound_lag := path[0].age;
  end;
  if bound_step = replies[0].step then
    return replies[0].age > WIN_AFTER + bound_lag;
  end;
  return later(bound_step, replies[0].step);
end;

-- a job has work due now that time may not pass
function job_due(j : job_i) : boolean;
var a : 0..31;
begin
  if !jobs[j].live then return false; end;
  a := job_age(j);
  if !jobs[j].mark_done & a >= ROUND_TRIP + (jobs[j].mark_late ? 1 : 0) then
    return true;
  end;
  if jobs[j].copies > 0 & a >= ROUND_TRIP + WIN_BEFORE + (jobs[j].late ? INTERVAL : 0) then
    return true;
  end;
  return false;
end;

function time_may_pass() : boolean;
begin
  if head_due() then return false; end;
  for j : job_i do
    if job_due(j) then return false; end;
  end;
  if path_count > 0 & (path[0].age >= LAG_MAX | path[0].step != 0) then
    return false;
  end;
  if rx_active & rx_reply.age >= 1 then return false; end;
  return true;
end;

procedure advance();
begin
  for k : path_i do
    if k < path_count then path[k].age := inc_age(path[k].age); end;
  end;
  for k : mark_i do
    if k < mark_count then marks[k].age := inc_age(marks[k].age); end;
  end;
  for k : reply_i do
    if k < reply_count then replies[k].age := inc_age(replies[k].age); end;
  end;
  if rx_active then rx_reply.age := inc_age(rx_reply.age); end;
  for j : job_i do
    if jobs[j].live & jobs[j].copies = 0 & jobs[j].mark_done then
      undefine jobs[j];
      jobs[j].live := false;
    end;
  end;
  phase := (phase + 1) % INTERVAL;
end;

-- MARK AND TICK
procedure tick();
var n : 0..MARK_DEPTH;
begin
  epoch := (epoch + 1) % TAG_COUNT;
  fault_used := false;

  -- no reply can reach an entry three intervals old, so a larger table
  -- clears it now to keep its fields out of the state
  if TABLE_SIZE >= 4 then
    clear_entry((epoch + 1) % TABLE_SIZE);
  end;
  if stopped & quiet < UP_TICKS & !slewing then quiet := quiet + 1; end;

  -- receive marks waiting since the previous tick
  n := 0;
  for k : mark_i do
    if k < mark_count then
      if !marks[k].waited then
        marks[n] := marks[k];
        marks[n].waited := true;
        n := n + 1;
      end;
    end;
  end;
  for k : mark_i do
    if k >= n then undefine marks[k]; end;
  end;
  mark_count := n;

  -- link timeout, which also forgets the last exchange while the link is down
  if accepted_tick then
    timeout := 0;
  elsif link_up | (FORGET_EXCHANGE & prev_valid) then
    if timeout + 1 >= LINK_TIMEOUT then
      link_down();
    else
      timeout := timeout + 1;
    end;
  end;
  accepted_tick := false;
end;

procedure issue_mark(lost : boolean; frame_lost : boolean);
var s : slot_t;
var j : job_i;
begin
  s := epoch % TABLE_SIZE;
  table[s].valid := true;
  table[s].answered := false;
  table[s].tag := epoch;
  table[s].gen_same := true;
  table[s].slewing := slewing;

  -- the station's side
  j := epoch % 2;
  assert !jobs[j].live | jobs[j].copies = 0 "station job reused too early";
  undefine jobs[j];
  jobs[j].live := false;
  if !lost then
    jobs[j].live := true;
    jobs[j].mark_done := false;
    jobs[j].mark_late := false;
    jobs[j].copies := frame_lost ? 0 : 1;
    jobs[j].late := false;
    jobs[j].stepped := false;
    jobs[j].clean := !frame_lost;
  end;
  if lost | frame_lost then disturb(); end;
end;

-- time passes within an interval
rule "time"
  time_may_pass() & phase < INTERVAL - 1
==>
begin
  advance();
end;

-- time reaches a tick, with the mark at phase 0; step 1 steps our time at
-- the tick, step 2 steps it across the mark, skip skips the previous frame
ruleset step : 0..2; skip : boolean; lost : boolean; frame_lost : boolean do
rule "tick"
  time_may_pass() & phase = INTERVAL - 1
  & (faults_on() | (step = 0 & !skip & !lost & !frame_lost))
  & (step = 0 ? 0 : 1) + (skip ? 1 : 0) + (lost ? 1 : 0) + (frame_lost ? 1 : 0) <= 1
  & (enabled | (!skip & !lost & !frame_lost))
  & (step != 2 | (!lost & !frame_lost))
==>
var s : slot_t;
begin
  advance();
  tick();
  if step > 0 then
    step_generation();
    our_generation();
  end;
  fault_used := step > 0 | skip | lost | frame_lost;
  if enabled & skip then
    s := (epoch + TAG_COUNT - 1) % TABLE_SIZE;
    if table[s].valid & table[s].tag = (epoch + TAG_COUNT - 1) % TAG_COUNT then
      clear_entry(s);
    end;
    disturb();
  end;
  if enabled & step != 2 then
    issue_mark(lost, frame_lost);
  elsif enabled then
    disturb();
  end;
end;
end;

-- SLEW AND STATION STEPS
rule "slew start"
  faults_on() & !fault_used & !slewing
==>
begin
  fault_used := true;
  slewing := true;
  our_generation();
end;

rule "slew end"
  slewing & !fault_used
==>
begin
  fault_used := true;
  slewing := false;
  our_generation();
end;

-- a station step between t2 and t3 of the exchanges in progress
rule "station step"
  faults_on() & !fault_used
  & exists j : job_i do jobs[j].live & jobs[j].copies > 0 & !jobs[j].mark_done end
==>
begin
  fault_used := true;
  for j : job_i do
    if jobs[j].live & jobs[j].copies > 0 & !jobs[j].mark_done then
      jobs[j].stepped := true;
    end;
  end;
  disturb();
end;

-- STATION MARK
procedure timed_mark(noise : boolean);
begin
  if path_count = PATH_DEPTH then
    error "timestamp path full";
  end;
  path[path_count].age := 0;
  path[path_count].step := 0;
  path[path_count].waited := false;
  path[path_count].noise := noise;
  path[path_count].gen_same := true;
  path_count := path_count + 1;
end;

-- fate 0 timed, 1 lost, 2 one unit late
ruleset j : job_i; fate : 0..2 do
rule "station mark"
  jobs[j].live & !jobs[j].mark_done
  & job_age(j) = ROUND_TRIP + (jobs[j].mark_late ? 1 : 0)
  & (fate = 0 | (faults_on() & !fault_used))
  & (fate != 2 | !jobs[j].mark_late)
==>
begin
  if fate != 0 then fault_used := true; end;
  if fate = 0 then
    timed_mark(false);
    jobs[j].mark_done := true;
  elsif fate = 1 then
    jobs[j].mark_done := true;
    disturb();
  else
    jobs[j].mark_late := true;
    disturb();
  end;
end;
end;

rule "noise mark"
  faults_on() & !fault_used & path_count < PATH_DEPTH
==>
begin
  timed_mark(true);
  fault_used := true;
  disturb();
end;

-- ROUTING
rule "receive mark delivered"
  path_count > 0
==>
var m : mark_t;
begin
  m := path[0];
  drop_path_head();
  if enabled then
    if mark_count < MARK_DEPTH then
      marks[mark_count] := m;
      mark_count := mark_count + 1;
    end;
  end;
end;

-- REPLY FRAMES
procedure lost_without_fault();
begin
  if stopped & quiet >= QUIET_TICKS & enabled then
    error "exchange lost with no fault";
  end;
end;

-- fate 0 on time, 1 lost, 2 corrupt, 3 late, 4 duplicated
ruleset j : job_i; fate : 0..4 do
rule "reply first byte"
  jobs[j].live & jobs[j].copies > 0
  & job_age(j) >= ROUND_TRIP - WIN_AFTER + (jobs[j].late ? INTERVAL : 0)
  & job_age(j) <= ROUND_TRIP + WIN_BEFORE + (jobs[j].late ? INTERVAL : 0)
  & (fate = 0 | (faults_on() & !fault_used))
  & (fate < 3 | (!jobs[j].late & (LATE_IN_A_ROW | !last_late)))
==>
begin
  if fate != 0 then fault_used := true; end;
  if fate = 3 then
    jobs[j].late := true;
    jobs[j].clean := false;
    last_late := true;
    disturb();
  elsif fate = 1 then
    jobs[j].copies := 0;
    disturb();
  else
    if !jobs[j].late then last_late := false; end;
    if rx_active then
      -- RX_RESTART: the frame in progress ends
      disturb();
    end;
    rx_active := true;
    rx_corrupt := fate = 2;
    rx_reply.tag := job_ex(j);
    rx_reply.age := 0;
    rx_reply.step := 0;
    rx_reply.stepped := jobs[j].stepped;
    rx_reply.clean := jobs[j].clean;
    jobs[j].clean := false;
    if fate = 4 then
      jobs[j].late := true;
      last_late := true;
      disturb();
    else
      jobs[j].copies := 0;
    end;
    if fate = 2 then disturb(); end;
    if !enabled then end_rx(); end;
  end;
end;
end;

rule "reply last byte"
  rx_active
==>
begin
  if !rx_corrupt then
    if reply_count < REPLY_DEPTH then
      replies[reply_count] := rx_reply;
      reply_count := reply_count + 1;
    elsif rx_reply.clean then
      lost_without_fault();
    end;
  end;
  end_rx();
end;

-- PAIRING DECISION

rule "decision"
  head_due()
==>
var r : reply_t;
var s : slot_t;
var found : 0..MARK_DEPTH;
var pick : mark_t;
var n : 0..MARK_DEPTH;
var rtt : rtt_t;
var valid : boolean;
var passes : boolean;
begin
  r := replies[0];
  pop_reply();
  s := r.tag % TABLE_SIZE;
  assert r.age + WIN_BEFORE < AGE_CAP "reply age saturated";
  passes := true;

  -- check 3, stale
  if !table[s].valid | table[s].tag != r.tag then
    if r.clean then lost_without_fault(); end;
    passes := false;
  end;

  -- check 4, duplicate
  if passes & table[s].answered then
    if r.clean then lost_without_fault(); end;
    passes := false;
  end;

  -- check 5, receive marks: older ones dropped, those in the window taken
  if passes then
    table[s].answered := true;
    found := 0;
    n := 0;
    undefine pick;
    for k : mark_i do
      if k < mark_count then
        if marks[k].step = r.step
           & marks[k].age <= r.age + WIN_BEFORE
           & marks[k].age + WIN_AFTER >= r.age then
          found := found + 1;
          pick := marks[k];
        elsif later(r.step, marks[k].step)
              | (marks[k].step = r.step & marks[k].age > r.age + WIN_BEFORE) then
          -- MARK_UNPAIRED
        else
          marks[n] := marks[k];
          n := n + 1;
        end;
      end;
    end;
    for k : mark_i do
      if k >= n then undefine marks[k]; end;
    end;
    mark_count := n;
    if found != 1 then
      lost_without_fault();
      passes := false;
    end;
  end;

  -- check 6, steps and slews
  if passes & (!table[s].gen_same | table[s].slewing | slewing | r.stepped) then
    if !slewing then lost_without_fault(); end;
    passes := false;
  end;

  -- exchange, with the RTT offset from the nominal round trip
  if passes then
    if pick.noise then
      rtt := 31;
    else
      rtt := entry_age(r.tag) - pick.age - ROUND_TRIP;
    end;
    valid := false;
    if link_up & !rtt_agree(rtt, accepted_rtt) then
      -- outlier
      lost_without_fault();
    else
      if link_up then
        valid := true;
      elsif prev_valid & (prev_tag + 1) % TAG_COUNT = r.tag
            & rtt_agree(rtt, prev_rtt) then
        link_up := true;
        valid := true;
      end;
      accepted_rtt := rtt;
      accepted_tick := true;
      timeout := 0;

      -- the result and its sample
      if valid then
        assert !pick.noise & mark_ex(pick) = r.tag "valid result pairs t4 of another exchange";
        assert pick.gen_same & table[s].gen_same "valid result mixes generations";
      end;
    end;
    prev_valid := true;
    prev_tag := r.tag;
    prev_rtt := rtt;
  end;
end;

-- HOST AND RESET
rule "faults stop"
  !stopped
==>
begin
  stopped := true;
  quiet := 0;
end;

rule "disable"
  faults_on() & enabled & !fault_used
==>
begin
  fault_used := true;
  enabled := false;
  clear_port();
  disturb();
end;

rule "enable"
  !enabled & !fault_used
==>
begin
  fault_used := true;
  enabled := true;
  disturb();
end;

rule "reset"
  faults_on() & !fault_used
==>
begin
  fault_used := true;
  clear_port();
  enabled := false;
  accepted_tick := false;
  disturb();
end;

-- START
startstate
begin
  phase := 0;
  epoch := 0;
  slewing := false;
  fault_used := false;
  enabled := true;
  undefine path;
  path_count := 0;
  undefine table;
  for j : job_i do
    undefine jobs[j];
    jobs[j].live := false;
  end;
  last_late := false;
  clear_port();
  accepted_tick := false;
  stopped := false;
  quiet := 0;
end;

-- PROPERTIES
invariant "an entry is answered only while valid"
  forall s : slot_t do
    table[s].valid | isundefined(table[s].answered)
  end;

invariant "the link is up once faults have stopped"
  !(stopped & quiet = UP_TICKS & enabled) | link_up;
