-- Drain, snoop and replay pipeline model

const
  OPS: 4;
  STORES: 2;
  LOADS: 2;
  MAX_EVENTS: 3;

  -- Set to true to let the core issue a load again after a DATA result
  REISSUE_AFTER_DATA: false;

  -- Set to true to answer a snoop in the cycle of the last bank write
  SNOOP_IN_WRITE_CYCLE: false;

  -- Set to true to unlock a line at its last bank write, before older entries
  RELEASE_AT_WRITE: false;

type
  pos_t: 0 .. OPS - 1;
  line_t: 0 .. 1;
  load_t: 0 .. LOADS - 1;
  ssn_t: 0 .. STORES + 1;
  store_t: 1 .. STORES;
  value_t: 0 .. 3;
  count_t: 0 .. 1;
  epoch_t: 0 .. MAX_EVENTS;
  ckpt_t: 0 .. 1;

  line_state_t: enum { LINE_I, LINE_S, LINE_M };
  fill_t: enum { FILL_NONE, FILL_SHARED, FILL_UNIQUE };
  load_state_t: enum { LD_IDLE, LD_PIPE, LD_WAIT_STORE, LD_WAIT_FILL, LD_DONE };
  path_t: enum { PATH_L1, PATH_FWD };
  verify_state_t: enum { V_IDLE, V_LOOKUP, V_REEXEC_WAIT, V_REEXEC_PIPE, V_REEXEC_FILL };
  event_t: enum { EV_BANK1, EV_BANK2, EV_REMOTE };
  phase_t: enum { PH_CORE, PH_ENV, PH_CLOCK };

  stamp_t: record
    valid: boolean;
    ssn: ssn_t;
    count: count_t;
  end;

  load_rec_t: record
    state: load_state_t;
    stage: 1 .. 4;
    pred: ssn_t;
    tag_hit: boolean;
    cancel: boolean;
    path: path_t;
    wait_ssn: ssn_t;
    has_result: boolean;
    value: value_t;
    nvul_ssn: ssn_t;
    nvul_count: count_t;
    committed_value: value_t;
  end;

  sb_entry_t: record
    ssn: store_t;
    line: line_t;
    granted: boolean;
    written: boolean;
    released: boolean;
  end;

var
  -- Program, fixed at reset
  ld_pos: array [load_t] of pos_t;
  ld_line: array [load_t] of line_t;
  ld_older: array [load_t] of ssn_t;
  st_pos: array [store_t] of pos_t;
  st_line: array [store_t] of line_t;
  same_row: boolean;

  -- Store queue and commit state
  st_ready: array [store_t] of boolean;
  ssn_verify: ssn_t;
  ssn_complete: ssn_t;
  loads_committed: 0 .. LOADS;

  -- Load queue and load pipes
  ld: array [load_t] of load_rec_t;

  -- Verify pipe
  v_state: verify_state_t;
  v_wait: 0 .. 2;
  v_stage: 1 .. 4;
  v_tag_hit: boolean;
  v_cancel: boolean;
  v_nvul_ssn: ssn_t;
  v_nvul_count: count_t;
  v_stamp: stamp_t;
  rollback_request: boolean;
  rollback_ckpt: ckpt_t;

  -- SSBF, one entry per line
  ssbf: array [line_t] of stamp_t;
  event_count: count_t;

  -- Store buffer
  sb: array [0 .. STORES - 1] of sb_entry_t;
  sb_count: 0 .. STORES;

  -- L1 and L2
  line_state: array [line_t] of line_state_t;
  l1_data: array [line_t] of value_t;
  locked: array [line_t] of 0 .. STORES;
  fill: array [line_t] of fill_t;
  l2_mem: array [line_t] of value_t;

  -- Snoop from the other agent, which then writes value 3
  snoop_pending: boolean;
  snoop_used: boolean;
  snoop_line: line_t;

  -- Core rollback to checkpoint 0, once
  core_rollback_used: boolean;

  -- Inputs of the current cycle and the choices open to them
  phase: phase_t;
  allow_issue: array [load_t] of array [0 .. 3] of boolean;
  allow_store: array [0 .. STORES] of boolean;
  allow_rollback: array [0 .. 2] of boolean;
  allow_write: array [0 .. 3] of boolean;
  allow_fill: array [0 .. 3] of boolean;
  allow_snoop: array [0 .. 2] of boolean;
  in_issue: array [load_t] of 0 .. 3;
  in_store: 0 .. STORES;
  in_write: 0 .. 3;
  in_fill: 0 .. 3;
  in_snoop: 0 .. 2;
  in_rollback: 0 .. 2;

  -- Reference: order of the events that change what a load may read
  events: array [0 .. MAX_EVENTS - 1] of event_t;
  event_total: epoch_t;
  last_instant: epoch_t;

-- Program helpers

function ckpt_mark(c: ckpt_t): pos_t;
begin
  if c = 0 then
    return 0;
  else
    return 2;
  end;
end;

function row_of(x: line_t): line_t;
begin
  if same_row then
    return 0;
  else
    return x;
  end;
end;

function load_ckpt(j: load_t): ckpt_t;
begin
  if ld_pos[j] >= 2 then
    return 1;
  else
    return 0;
  end;
end;

function stamp_le(a_ssn: ssn_t; a_count: count_t; b_ssn: ssn_t; b_count: count_t): boolean;
begin
  return a_ssn < b_ssn | (a_ssn = b_ssn & a_count <= b_count);
end;

-- Reference value of load j after the first e events. An own store stops
-- hiding memory once its bytes are in the L1, not when ssn_complete passes it,
-- because a snoop can hand those bytes to the other agent before that.

function ref_value(j: load_t; e: epoch_t): value_t;
var
  in_l1: array [store_t] of boolean;
  mem: value_t;
  result: value_t;
begin
  for k: store_t do
    in_l1[k] := false;
  end;
  mem := 0;
  for i: 0 .. MAX_EVENTS - 1 do
    if i < e then
      switch events[i]
      case EV_BANK1:
        in_l1[1] := true;
        if st_line[1] = ld_line[j] then
          mem := 1;
        end;
      case EV_BANK2:
        in_l1[2] := true;
        if st_line[1] = st_line[2] then
          in_l1[1] := true;
        end;
        if st_line[2] = ld_line[j] then
          mem := 2;
        end;
      case EV_REMOTE:
        if snoop_line = ld_line[j] then
          mem := 3;
        end;
      endswitch;
    end;
  end;

  result := mem;
  for k: store_t do
    if k <= ld_older[j] & !in_l1[k] & st_line[k] = ld_line[j] then
      result := k;
    end;
  end;
  return result;
end;

procedure record_event(ev: event_t);
begin
  assert event_total < MAX_EVENTS "event log overflow";
  events[event_total] := ev;
  event_total := event_total + 1;
end;

-- Commit a load and check it against an in-order read

procedure commit_load(j: load_t);
var
  found: boolean;
  instant: epoch_t;
begin
  assert j = loads_committed "loads commit out of order";
  found := false;
  instant := 0;
  for e: epoch_t do
    if !found & e >= last_instant & e <= event_total then
      if ref_value(j, e) = ld[j].value then
        found := true;
        instant := e;
      end;
    end;
  end;
  assert found "committed load value is not an in-order read";
  last_instant := instant;
  ld[j].committed_value := ld[j].value;
  loads_committed := loads_committed + 1;
end;

-- Verify helpers

function next_is_load(j: load_t): boolean;
begin
  return j = loads_committed
    & forall k: store_t do k <= ssn_verify | st_pos[k] > ld_pos[j] endforall;
end;

function next_is_store(k: store_t): boolean;
begin
  return k = ssn_verify + 1
    & forall j: load_t do j < loads_committed | ld_pos[j] > st_pos[k] endforall;
end;

function verify_load(): load_t;
begin
  return loads_committed;
end;

-- SSBF writes

procedure ssbf_granule_write(x: line_t; s: ssn_t);
begin
  ssbf[x].valid := true;
  ssbf[x].ssn := s;
  ssbf[x].count := 0;
end;

procedure ssbf_row_write(x: line_t; s: ssn_t; c: count_t);
begin
  for y: line_t do
    if row_of(y) = row_of(x) then
      if !ssbf[y].valid then
        ssbf[y].valid := true;
        ssbf[y].ssn := s;
        ssbf[y].count := c;
      elsif stamp_le(ssbf[y].ssn, ssbf[y].count, s, c) then
        ssbf[y].ssn := s;
        ssbf[y].count := c;
      end;
    end;
  end;
end;

-- Cancel loads whose bank read is still to come. The pipes have already
-- stepped this cycle, so a bank read of this cycle saw the old set.
procedure cancel_line(x: line_t);
begin
  for j: load_t do
    if ld[j].state = LD_PIPE & ld_line[j] = x then
      ld[j].cancel := true;
    end;
  end;
  if v_state = V_REEXEC_PIPE then
    if ld_line[verify_load()] = x then
      v_cancel := true;
    end;
  end;
end;

-- Input choices

function bit(choice: 0 .. 3; b: 0 .. 1): boolean;
begin
  if b = 0 then
    return choice % 2 = 1;
  else
    return choice / 2 = 1;
  end;
end;

function issue_ok(j: load_t; choice: 0 .. 3): boolean;
var
  can_issue: boolean;
begin
  if choice = 0 then
    return true;
  end;
  if j < loads_committed then
    return false;
  end;
  switch ld[j].state
  case LD_IDLE:
    can_issue := true;
  case LD_WAIT_STORE:
    can_issue := st_ready[ld[j].wait_ssn] | ssn_complete >= ld[j].wait_ssn;
  case LD_WAIT_FILL:
    can_issue := fill[ld_line[j]] = FILL_NONE;
  case LD_DONE:
    can_issue := REISSUE_AFTER_DATA;
  else
    can_issue := false;
  endswitch;
  if !can_issue then
    return false;
  end;
  -- Choice 1 has no prediction, 2 and 3 predict store 1 and 2. A prediction
  -- of a store on another line reads the L1 like no prediction, so leave it out.
  if choice = 1 then
    return true;
  end;
  return ssn_complete < choice - 1 & choice - 1 <= ld_older[j]
    & st_line[choice - 1] = ld_line[j];
end;

-- Stores are issued in program order
function store_ok(choice: 0 .. STORES): boolean;
begin
  if choice = 0 then
    return true;
  end;
  return !st_ready[choice] & choice > ssn_verify
    & forall k: store_t do k >= choice | st_ready[k] | k <= ssn_verify endforall;
end;

function write_ok(choice: 0 .. 3): boolean;
begin
  for e: 0 .. STORES - 1 do
    if bit(choice, e) then
      if e >= sb_count then
        return false;
      end;
      if !sb[e].granted then
        return false;
      end;
      -- Two entries of one line are in one lane, which writes them in order
      if e = 1 & sb[0].line = sb[1].line & !sb[0].written then
        return false;
      end;
    end;
  end;
  return true;
end;

function fill_ok(choice: 0 .. 3): boolean;
begin
  for x: line_t do
    if bit(choice, x) then
      if fill[x] = FILL_NONE then
        return false;
      end;
    end;
  end;
  return true;
end;

function line_used(x: line_t): boolean;
begin
  return (exists k: store_t do st_line[k] = x endexists)
    | (exists j: load_t do ld_line[j] = x endexists);
end;

function snoop_ok(choice: 0 .. 2): boolean;
begin
  if choice = 0 then
    return true;
  end;
  return !snoop_used & line_used(choice - 1);
end;

-- The core rolls back once, to the oldest checkpoint, while work is left
function rollback_ok(choice: 0 .. 2): boolean;
begin
  if choice = 0 then
    return true;
  end;
  return choice = 1 & !core_rollback_used & !rollback_request
    & loads_committed < LOADS;
end;

function core_has_choice(): boolean;
begin
  return (exists c: 1 .. 3 do allow_issue[0][c] | allow_issue[1][c] endexists)
    | (exists c: 1 .. STORES do allow_store[c] endexists)
    | (exists c: 1 .. 2 do allow_rollback[c] endexists);
end;

function env_has_choice(): boolean;
begin
  return (exists c: 1 .. 3 do allow_write[c] | allow_fill[c] endexists)
    | (exists c: 1 .. 2 do allow_snoop[c] endexists);
end;

procedure clear_inputs();
begin
  for j: load_t do
    in_issue[j] := 0;
  end;
  in_store := 0;
  in_write := 0;
  in_fill := 0;
  in_snoop := 0;
  in_rollback := 0;
end;

-- Load pipe stages

procedure issue_load(j: load_t; choice: 1 .. 3);
begin
  ld[j].state := LD_PIPE;
  ld[j].stage := 1;
  ld[j].pred := choice - 1;
  ld[j].cancel := false;
  ld[j].tag_hit := line_state[ld_line[j]] != LINE_I;
  undefine ld[j].path;
  undefine ld[j].wait_ssn;
end;

procedure load_result(j: load_t; v: value_t; s: ssn_t; c: count_t);
begin
  ld[j].state := LD_DONE;
  undefine ld[j].stage;
  undefine ld[j].pred;
  undefine ld[j].tag_hit;
  undefine ld[j].cancel;
  undefine ld[j].path;
  ld[j].has_result := true;
  ld[j].value := v;
  ld[j].nvul_ssn := s;
  ld[j].nvul_count := c;
end;

procedure load_wait(j: load_t; st: load_state_t; s: ssn_t);
begin
  ld[j].state := st;
  ld[j].wait_ssn := s;
  undefine ld[j].stage;
  undefine ld[j].pred;
  undefine ld[j].tag_hit;
  undefine ld[j].cancel;
  undefine ld[j].path;
end;

procedure load_replay_now(j: load_t);
begin
  ld[j].state := LD_IDLE;
  undefine ld[j].stage;
  undefine ld[j].pred;
  undefine ld[j].tag_hit;
  undefine ld[j].cancel;
  undefine ld[j].path;
  undefine ld[j].wait_ssn;
end;

procedure request_fill(x: line_t; kind: fill_t);
begin
  if fill[x] = FILL_NONE then
    fill[x] := kind;
  end;
end;

procedure step_load(j: load_t);
var
  p: ssn_t;
  x: line_t;
begin
  x := ld_line[j];
  switch ld[j].stage
  case 3:
    p := ld[j].pred;
    ld[j].path := PATH_L1;
    if p != 0 then
      if ssn_complete < p & p <= ld_older[j] & st_line[p] = x then
        if !st_ready[p] then
          load_wait(j, LD_WAIT_STORE, p);
          return;
        end;
        ld[j].path := PATH_FWD;
      end;
    end;
    if ld[j].path = PATH_L1 & !ld[j].tag_hit then
      if line_state[x] = LINE_I then
        request_fill(x, FILL_SHARED);
      end;
      load_wait(j, LD_WAIT_FILL, 0);
      return;
    end;
    ld[j].stage := 4;
  case 4:
    if ld[j].path = PATH_FWD then
      load_result(j, ld[j].pred, ld[j].pred, 0);
    elsif ld[j].cancel then
      load_replay_now(j);
    else
      assert line_state[x] != LINE_I "bank read of an absent line";
      load_result(j, l1_data[x], ssn_complete, event_count);
    end;
  else
    ld[j].stage := ld[j].stage + 1;
  endswitch;
end;

-- Verify pipe

procedure verify_step();
var
  j: load_t;
  x: line_t;
begin
  if rollback_request then
    return;
  end;

  switch v_state
  case V_IDLE:
    -- Verify the next store
    for k: store_t do
      if next_is_store(k) & st_ready[k] then
        ssbf_granule_write(st_line[k], k);
        ssn_verify := k;
        if sb_count > 0 then
          if sb[sb_count - 1].line = st_line[k] & !sb[sb_count - 1].granted
             & !sb[sb_count - 1].written & sb[sb_count - 1].ssn = k - 1 then
            sb[sb_count - 1].ssn := k;
            return;
          end;
        end;
        sb[sb_count].ssn := k;
        sb[sb_count].line := st_line[k];
        sb[sb_count].granted := false;
        sb[sb_count].written := false;
        sb[sb_count].released := false;
        sb_count := sb_count + 1;
        return;
      end;
    end;

    -- Start a load lookup
    if loads_committed < LOADS then
      j := loads_committed;
      if next_is_load(j) & ld[j].has_result then
        v_state := V_LOOKUP;
        v_wait := 2;
        v_nvul_ssn := ld[j].nvul_ssn;
        v_nvul_count := ld[j].nvul_count;
      end;
    end;

  case V_LOOKUP:
    v_wait := v_wait - 1;
    if v_wait = 0 then
      j := verify_load();
      if !v_stamp.valid
         | stamp_le(v_stamp.ssn, v_stamp.count, v_nvul_ssn, v_nvul_count) then
        commit_load(j);
        v_state := V_IDLE;
      else
        v_state := V_REEXEC_WAIT;
      end;
      undefine v_wait;
      undefine v_nvul_ssn;
      undefine v_nvul_count;
      undefine v_stamp;
    end;

  case V_REEXEC_WAIT:
    j := verify_load();
    if ssn_complete >= ld_older[j] then
      v_state := V_REEXEC_PIPE;
      v_stage := 1;
      v_cancel := false;
      v_tag_hit := line_state[ld_line[j]] != LINE_I;
    end;

  case V_REEXEC_PIPE:
    j := verify_load();
    x := ld_line[j];
    if v_stage < 4 then
      v_stage := v_stage + 1;
    elsif v_cancel | !v_tag_hit then
      if !v_tag_hit & line_state[x] = LINE_I then
        request_fill(x, FILL_SHARED);
        v_state := V_REEXEC_FILL;
      else
        v_state := V_REEXEC_WAIT;
      end;
      undefine v_stage;
      undefine v_cancel;
      undefine v_tag_hit;
    else
      assert line_state[x] != LINE_I "re-execution reads an absent line";
      if l1_data[x] != ld[j].value then
        ld[j].value := l1_data[x];
        rollback_request := true;
        rollback_ckpt := load_ckpt(j);
      end;
      commit_load(j);
      v_state := V_IDLE;
      undefine v_stage;
      undefine v_cancel;
      undefine v_tag_hit;
    end;

  case V_REEXEC_FILL:
    if fill[ld_line[verify_load()]] = FILL_NONE then
      v_state := V_REEXEC_WAIT;
    end;
  endswitch;
end;

-- Rollback to checkpoint c

procedure rollback(c: ckpt_t);
var
  mark: pos_t;
begin
  mark := ckpt_mark(c);

  -- Replay silent loads from the LQ
  for j: load_t do
    if j < loads_committed & ld_pos[j] >= mark then
      assert ld[j].value = ld[j].committed_value "replay returns a value other than the committed one";
    end;
  end;

  -- Squash the rest after the mark
  for j: load_t do
    if j >= loads_committed & ld_pos[j] >= mark then
      ld[j].state := LD_IDLE;
      undefine ld[j].stage;
      undefine ld[j].pred;
      undefine ld[j].tag_hit;
      undefine ld[j].cancel;
      undefine ld[j].path;
      undefine ld[j].wait_ssn;
      ld[j].has_result := false;
      undefine ld[j].value;
      undefine ld[j].nvul_ssn;
      undefine ld[j].nvul_count;
    end;
  end;
  for k: store_t do
    if k > ssn_verify & st_pos[k] >= mark then
      st_ready[k] := false;
    end;
  end;

  -- Wake every waiting load
  for j: load_t do
    if ld[j].state = LD_WAIT_STORE | ld[j].state = LD_WAIT_FILL then
      ld[j].state := LD_IDLE;
      undefine ld[j].wait_ssn;
    end;
  end;

  -- Drop verify work on a squashed load
  if loads_committed < LOADS & v_state != V_IDLE then
    if ld_pos[verify_load()] >= mark then
      v_state := V_IDLE;
      undefine v_wait;
      undefine v_stage;
      undefine v_tag_hit;
      undefine v_cancel;
      undefine v_nvul_ssn;
      undefine v_nvul_count;
      undefine v_stamp;
    end;
  end;

  rollback_request := false;
  undefine rollback_ckpt;
end;

-- One clock cycle

procedure clock();
var
  x: line_t;
  e_ssn: ssn_t;
  e_count: count_t;
  done_move: boolean;
  younger_in_l1: boolean;
  held: array [line_t] of boolean;
begin
  -- Apply a rollback the core took in this cycle
  if rollback_request then
    rollback(rollback_ckpt);
  elsif in_rollback != 0 then
    core_rollback_used := true;
    rollback(in_rollback - 1);
  end;

  -- Advance load pipes on start-of-cycle state
  for j: load_t do
    if ld[j].state = LD_PIPE then
      step_load(j);
    end;
  end;
  for j: load_t do
    if in_issue[j] != 0 then
      issue_load(j, in_issue[j]);
    end;
  end;

  -- Verify on start-of-cycle state
  verify_step();

  -- Register the lock and the younger store in the L1 for the snoop unit
  for y: line_t do
    held[y] := locked[y] > 0;
  end;
  younger_in_l1 := false;
  if sb_count = 2 then
    younger_in_l1 := sb[1].written & !sb[0].written;
  end;

  -- Write granted store-buffer entries
  for e: 0 .. STORES - 1 do
    if bit(in_write, e) then
      x := sb[e].line;
      assert line_state[x] = LINE_M & locked[x] > 0 "drain writes a line it does not hold";
      l1_data[x] := sb[e].ssn;
      sb[e].granted := false;
      sb[e].written := true;
      if sb[e].ssn = 1 then
        record_event(EV_BANK1);
      else
        record_event(EV_BANK2);
      end;
    end;
  end;

  -- Release locks in entry order
  -- A written entry keeps its lock until every older entry is written, as a
  -- lane slot does in the design. An entry leaves the buffer in the cycle of
  -- its release, so each lock is released once.
  for e: 0 .. STORES - 1 do
    if e < sb_count then
      if sb[e].written & !sb[e].released & (RELEASE_AT_WRITE | e = 0 | sb[0].written) then
        locked[sb[e].line] := locked[sb[e].line] - 1;
        sb[e].released := true;
      end;
    end;
  end;

  -- Fill responses
  for y: line_t do
    if bit(in_fill, y) then
      if fill[y] = FILL_UNIQUE then
        line_state[y] := LINE_M;
      else
        line_state[y] := LINE_S;
      end;
      l1_data[y] := l2_mem[y];
      fill[y] := FILL_NONE;
      cancel_line(y);
    end;
  end;

  -- Accept a snoop
  if in_snoop != 0 then
    snoop_pending := true;
    snoop_used := true;
    snoop_line := in_snoop - 1;
  end;

  -- Answer the snoop once its line is unlocked
  if snoop_pending & locked[snoop_line] = 0
     & (SNOOP_IN_WRITE_CYCLE | !held[snoop_line]) then
    x := snoop_line;
    if line_state[x] != LINE_I then
      -- Stamp past a younger store whose bytes are already in the L1
      if younger_in_l1 then
        e_ssn := sb[1].ssn + 1;
        e_count := 0;
      else
        assert event_count < 1 "event count overflow";
        e_ssn := ssn_complete;
        e_count := event_count + 1;
      end;
      event_count := e_count;
      ssbf_row_write(x, e_ssn, e_count);
      if line_state[x] = LINE_M then
        l2_mem[x] := l1_data[x];
      end;
      line_state[x] := LINE_I;
      undefine l1_data[x];
      cancel_line(x);
    end;
    l2_mem[x] := 3;
    record_event(EV_REMOTE);
    snoop_pending := false;
  end;

  -- Grant lanes in store-buffer order
  -- A lane's lookup goes through control-pipe stages 1 and 2, and stage 2
  -- checks the state and takes the lock in one step, which is this grant. The
  -- first word can then be written in the next cycle (the grant cycle of the
  -- store buffer), and the lock is released once the entry and every older
  -- entry are written. The environment picks the write cycle, so every lane
  -- timing of the design is included. A second entry of a locked line is
  -- granted too, because it sits in the same lane, and a waiting snoop refuses
  -- new grants of its line. A lookup
  -- that hits before the older entry holds its grant looks again, which is the
  -- order condition below.
  for e: 0 .. STORES - 1 do
    if e < sb_count then
      x := sb[e].line;
      if !sb[e].granted & !sb[e].written then
        if line_state[x] = LINE_M & !(snoop_pending & snoop_line = x)
           & (e = 0 | sb[0].granted | sb[0].written) then
          locked[x] := locked[x] + 1;
          sb[e].granted := true;
        elsif line_state[x] != LINE_M then
          request_fill(x, FILL_UNIQUE);
        end;
      end;
    end;
  end;

  -- Complete written entries in order
  done_move := false;
  while sb_count > 0 & sb[0].written do
    ssn_complete := sb[0].ssn;
    for e: 0 .. STORES - 2 do
      if e + 1 < sb_count then
        sb[e] := sb[e + 1];
      end;
    end;
    sb_count := sb_count - 1;
    undefine sb[sb_count];
    done_move := true;
  end;
  if done_move then
    event_count := 0;
  end;

  -- Store issue
  if in_store != 0 then
    st_ready[in_store] := true;
  end;

  -- Sample the SSBF for a lookup started this cycle
  if v_state = V_LOOKUP & v_wait = 2 then
    x := ld_line[verify_load()];
    v_stamp := ssbf[x];
  end;

  clear_inputs();
end;

function finished(): boolean;
begin
  return loads_committed = LOADS & ssn_verify = STORES & sb_count = 0
    & !snoop_pending & !rollback_request;
end;

procedure start_cycle();
begin
  for c: 0 .. 3 do
    allow_issue[0][c] := issue_ok(0, c);
    allow_issue[1][c] := issue_ok(1, c);
    allow_write[c] := write_ok(c);
    allow_fill[c] := fill_ok(c);
  end;
  for c: 0 .. STORES do
    allow_store[c] := store_ok(c);
  end;
  for c: 0 .. 2 do
    allow_rollback[c] := rollback_ok(c);
    allow_snoop[c] := snoop_ok(c);
  end;

  if core_has_choice() then
    phase := PH_CORE;
  elsif env_has_choice() then
    phase := PH_ENV;
  else
    phase := PH_CLOCK;
  end;
end;

procedure reset_program();
begin
  for k: store_t do
    st_ready[k] := false;
  end;
  ssn_verify := 0;
  ssn_complete := 0;
  loads_committed := 0;
  for j: load_t do
    ld[j].state := LD_IDLE;
    undefine ld[j].stage;
    undefine ld[j].pred;
    undefine ld[j].tag_hit;
    undefine ld[j].cancel;
    undefine ld[j].path;
    undefine ld[j].wait_ssn;
    ld[j].has_result := false;
    undefine ld[j].value;
    undefine ld[j].nvul_ssn;
    undefine ld[j].nvul_count;
    undefine ld[j].committed_value;
  end;
  v_state := V_IDLE;
  undefine v_wait;
  undefine v_stage;
  undefine v_tag_hit;
  undefine v_cancel;
  undefine v_nvul_ssn;
  undefine v_nvul_count;
  undefine v_stamp;
  rollback_request := false;
  undefine rollback_ckpt;
  for x: line_t do
    ssbf[x].valid := false;
    undefine ssbf[x].ssn;
    undefine ssbf[x].count;
    line_state[x] := LINE_I;
    undefine l1_data[x];
    locked[x] := 0;
    fill[x] := FILL_NONE;
    l2_mem[x] := 0;
  end;
  event_count := 0;
  undefine sb;
  sb_count := 0;
  snoop_pending := false;
  snoop_used := false;
  undefine snoop_line;
  core_rollback_used := false;
  clear_inputs();
  undefine events;
  event_total := 0;
  last_instant := 0;
end;

-- Programs: store, load, store, load on one line or two, and store, store,
-- load, load with the second store and both loads on the other line

procedure set_program(second_store: pos_t; lines: 0 .. 7; row: boolean);
var
  j: 0 .. LOADS;
begin
  st_pos[1] := 0;
  st_pos[2] := second_store;
  j := 0;
  for i: pos_t do
    if i != st_pos[1] & i != st_pos[2] then
      ld_pos[j] := i;
      j := j + 1;
    end;
  end;

  st_line[1] := 0;
  st_line[2] := lines % 2;
  ld_line[0] := (lines / 2) % 2;
  ld_line[1] := (lines / 4) % 2;
  same_row := row & lines != 0;

  for l: load_t do
    ld_older[l] := 0;
    for k: store_t do
      if st_pos[k] < ld_pos[l] then
        ld_older[l] := k;
      end;
    end;
  end;

  reset_program();
  start_cycle();
end;

-- The first program runs with A and B in different rows only, to keep the
-- check under five minutes
ruleset lines: 0 .. 7 do
  startstate "store, load, store, load"
  begin
    set_program(2, lines, false);
  end;
end;

ruleset row: boolean do
  startstate "store, store, load, load"
  begin
    set_program(1, 7, row);
  end;
end;

-- Core inputs, then other-agent and L2 inputs, then the clock edge

ruleset i0: 0 .. 3; i1: 0 .. 3; st: 0 .. STORES; rb: 0 .. 2 do
  rule "core"
    phase = PH_CORE & !finished()
    & allow_issue[0][i0] & allow_issue[1][i1] & allow_store[st] & allow_rollback[rb]
  ==>
  begin
    in_issue[0] := i0;
    in_issue[1] := i1;
    in_store := st;
    in_rollback := rb;
    if env_has_choice() then
      phase := PH_ENV;
    else
      clock();
      start_cycle();
    end;
  end;
end;

ruleset wr: 0 .. 3; fl: 0 .. 3; sn: 0 .. 2 do
  rule "environment"
    phase = PH_ENV & !finished()
    & allow_write[wr] & allow_fill[fl] & allow_snoop[sn]
  ==>
  begin
    in_write := wr;
    in_fill := fl;
    in_snoop := sn;
    clock();
    start_cycle();
  end;
end;

rule "clock"
  phase = PH_CLOCK & !finished()
==>
begin
  clock();
  start_cycle();
end;

rule "program ends"
  finished()
==>
begin
  reset_program();
  start_cycle();
end;

invariant "store buffer holds verified stores only"
  forall e: 0 .. STORES - 1 do
    e < sb_count -> (sb[e].ssn <= ssn_verify & sb[e].ssn > ssn_complete)
  endforall;

invariant "completion never passes verification"
  ssn_complete <= ssn_verify;
