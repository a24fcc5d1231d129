-- ============================================================================
-- message.m : lockstep replay and verified store release, message level
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  FAULT_BUDGET : 2;
  -- One retry instead of three, so that a second fault reaches HELD.
  RETRY_LIMIT  : 1;
  SB_DEPTH     : 2;
  COMPARE_SKEW : 2;
  INPUT_DEPTH  : 3;

  -- Program: store, device load into r1, r2 := r1 + 1, end. A fetch error
  -- traps to the handler, which returns to mepc.
  PC_STORE : 0;
  PC_LOAD  : 1;
  PC_ADD   : 2;
  PC_END   : 3;
  PC_TRAP  : 4;

  STORE_VALUE : 1;
  ERROR_VALUE : 3;

  -- Review fixes, all on as specified
  LATCH_MISMATCH   : true;
  DROP_UNISSUED    : true;
  SLOT_KEEPS_ERROR : true;
  HELD_ON_SLOT_PC  : true;

-- ============================================================================
-- Types
-- ============================================================================

type
  pc_t    : 0..4;
  value_t : 0..3;
  count_t : 0..3;
  role_t  : 0..1;

  core_state_e : enum { CORE_RESET, CORE_RUN, CORE_WAIT_LOAD, CORE_DONE };
  pair_state_e : enum { PAIR_RUN, PAIR_DRAIN, PAIR_HELD };
  msg_kind_e   : enum { MSG_STORE, MSG_LOAD, MSG_RETIRE };
  input_kind_e : enum { IN_FETCH, IN_LOAD };
  sb_state_e   : enum { SB_UNCOMPARED, SB_VERIFIED, SB_ISSUED };
  slot_state_e : enum { SLOT_FREE, SLOT_WAIT, SLOT_FULL };

  arch_t : record
    pc   : pc_t;
    r1   : value_t;
    r2   : value_t;
    mepc : pc_t;
  end;

  core_t : record
    state : core_state_e;
    arch  : arch_t;
  end;

  -- A store carries the final retire record of its instruction
  message_t : record
    kind  : msg_kind_e;
    pc    : pc_t;
    next  : pc_t;
    value : value_t;
    trap  : boolean;
    bad   : boolean;
  end;

  input_t : record
    kind  : input_kind_e;
    failed : boolean;
    value  : value_t;
  end;

  sb_entry_t : record
    state : sb_state_e;
    load  : boolean;
    pc    : pc_t;
    bad   : boolean;
  end;

  slot_t : record
    state    : slot_state_e;
    pc       : pc_t;
    value    : value_t;
    failed   : boolean;
    armed    : boolean;
    answered : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  core          : array [role_t] of core_t;
  shadow_input  : array [0..INPUT_DEPTH-1] of input_t;
  shadow_count  : 0..INPUT_DEPTH;
  load_rsp      : input_t;
  load_rsp_valid: boolean;
  compare_queue : array [0..COMPARE_SKEW-1] of message_t;
  compare_count : 0..COMPARE_SKEW;
  latched       : boolean;
  held_request  : boolean;
  sb            : array [0..SB_DEPTH-1] of sb_entry_t;
  sb_count      : 0..SB_DEPTH;
  slot          : slot_t;
  read_busy     : boolean;
  write_busy    : boolean;
  pair          : pair_state_e;
  retry         : 0..RETRY_LIMIT;
  golden        : arch_t;
  reference     : arch_t;
  faults        : 0..FAULT_BUDGET;
  device_reads  : count_t;
  device_value  : value_t;
  device_error  : boolean;
  stores_written: count_t;

-- ============================================================================
-- Helpers
-- ============================================================================

procedure take_fault();
begin
  assert faults < FAULT_BUDGET "fault budget exceeded";
  faults := faults + 1;
end;

procedure push_shadow_input(kind : input_kind_e; failed : boolean; value : value_t);
begin
  assert shadow_count < INPUT_DEPTH "shadow input queue overflow";
  shadow_input[shadow_count].kind  := kind;
  shadow_input[shadow_count].failed := failed;
  shadow_input[shadow_count].value := value;
  shadow_count := shadow_count + 1;
end;

procedure pop_shadow_input();
begin
  for i : 0..INPUT_DEPTH-2 do
    shadow_input[i] := shadow_input[i + 1];
  end;
  undefine shadow_input[INPUT_DEPTH-1];
  shadow_count := shadow_count - 1;
end;

procedure push_compare(m : message_t);
begin
  assert compare_count < COMPARE_SKEW "main core ran past the compare skew";
  compare_queue[compare_count] := m;
  compare_count := compare_count + 1;
end;

procedure sb_remove(index : 0..SB_DEPTH-1);
begin
  for i : 0..SB_DEPTH-2 do
    if i >= index then
      sb[i] := sb[i + 1];
    end;
  end;
  undefine sb[SB_DEPTH-1];
  sb_count := sb_count - 1;
end;

procedure sb_allocate(m : message_t);
begin
  assert sb_count < SB_DEPTH "store buffer overflow";
  sb[sb_count].state := SB_UNCOMPARED;
  sb[sb_count].load  := (m.kind = MSG_LOAD);
  sb[sb_count].pc    := m.pc;
  sb[sb_count].bad   := m.bad;
  sb_count := sb_count + 1;
end;

function oldest_uncompared() : 0..SB_DEPTH;
begin
  for i : 0..SB_DEPTH-1 do
    if i < sb_count then
      if sb[i].state = SB_UNCOMPARED then
        return i;
      end;
    end;
  end;
  return SB_DEPTH;
end;

function older_store_pending(index : 0..SB_DEPTH-1) : boolean;
begin
  for i : 0..SB_DEPTH-1 do
    if i < index then
      if !sb[i].load then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure free_slot();
begin
  undefine slot;
  slot.state := SLOT_FREE;
end;

-- ============================================================================
-- Core behaviour
-- ============================================================================

-- One instruction from RUN. Loads stop in WAIT_LOAD until their response.
procedure execute(var c : core_t; fetch_error : boolean; var m : message_t);
begin
  m.kind  := MSG_RETIRE;
  m.pc    := c.arch.pc;
  m.value := 0;
  m.trap  := false;
  m.bad   := false;

  if fetch_error then
    m.next := PC_TRAP;
    m.trap := true;
    c.arch.mepc := c.arch.pc;
    c.arch.pc := PC_TRAP;
    return;
  end;

  switch c.arch.pc
  case PC_STORE:
    m.kind  := MSG_STORE;
    m.next  := PC_LOAD;
    m.value := STORE_VALUE;
    c.arch.pc := PC_LOAD;
  case PC_LOAD:
    m.kind := MSG_LOAD;
    m.next := PC_LOAD;
    c.state := CORE_WAIT_LOAD;
  case PC_ADD:
    m.next  := PC_END;
    m.value := (c.arch.r1 + 1) % 4;
    c.arch.r2 := m.value;
    c.arch.pc := PC_END;
  case PC_TRAP:
    m.next := c.arch.mepc;
    c.arch.pc := c.arch.mepc;
  else
    error "core executes past the end";
  end;
end;

procedure complete_load(var c : core_t; rsp : input_t; var m : message_t);
begin
  if rsp.failed then
    c.arch.r1 := ERROR_VALUE;
  else
    c.arch.r1 := rsp.value;
  end;
  c.arch.pc := PC_ADD;
  c.state   := CORE_RUN;
  m.kind  := MSG_RETIRE;
  m.pc    := PC_LOAD;
  m.next  := PC_ADD;
  m.value := c.arch.r1;
  m.trap  := false;
  m.bad   := false;
end;

-- ============================================================================
-- Commit and compare
-- ============================================================================

procedure commit(m : message_t);
begin
  assert m.pc = reference.pc "commit out of program order";

  if m.trap then
    assert m.next = PC_TRAP "trap record with a wrong next PC";
    reference.mepc := m.pc;
    reference.pc   := PC_TRAP;
    golden.mepc    := m.pc;
  else
    switch m.pc
    case PC_STORE:
      reference.pc := PC_LOAD;
    case PC_LOAD:
      assert device_reads = 1 "load committed without exactly one bus read";
      if device_error then
        assert m.value = ERROR_VALUE "replayed load lost its error status";
      else
        assert m.value = device_value "load committed with a wrong value";
      end;
      reference.r1 := m.value;
      golden.r1    := m.value;
      reference.pc := PC_ADD;
    case PC_ADD:
      assert m.value = (reference.r1 + 1) % 4 "register write with a wrong value";
      reference.r2 := m.value;
      golden.r2    := m.value;
      reference.pc := PC_END;
    case PC_TRAP:
      reference.pc := reference.mepc;
    end;
  end;
  assert m.next = reference.pc "record with a wrong next PC";
  golden.pc := m.next;

  -- Replay slot frees on its own instruction's commit
  if slot.state != SLOT_FREE & m.pc = slot.pc then
    if HELD_ON_SLOT_PC & slot.armed & !slot.answered then
      held_request := true;
      latched := true;
    else
      free_slot();
    end;
  end;
end;

procedure accept(m : message_t);
var index : 0..SB_DEPTH;
begin
  if m.kind != MSG_RETIRE then
    index := oldest_uncompared();
    assert index < SB_DEPTH "compared data request has no store buffer entry";
    assert sb[index].load = (m.kind = MSG_LOAD) & sb[index].pc = m.pc
      "store buffer entry does not match its compare";
    sb[index].state := SB_VERIFIED;
  end;
  if m.kind != MSG_LOAD then
    commit(m);
  end;
end;

procedure compare(shadow_message : message_t);
var main_message : message_t;
var index : 0..SB_DEPTH;
begin
  assert compare_count > 0 "shadow output with no main output to compare";
  main_message := compare_queue[0];
  for i : 0..COMPARE_SKEW-2 do
    compare_queue[i] := compare_queue[i + 1];
  end;
  undefine compare_queue[COMPARE_SKEW-1];
  compare_count := compare_count - 1;

  if latched & LATCH_MISMATCH then
    return;
  end;
  if main_message.bad | shadow_message.bad | main_message != shadow_message then
    latched := true;
    if main_message.kind != MSG_RETIRE then
      index := oldest_uncompared();
      sb_remove(index);
    end;
  else
    accept(main_message);
  end;
end;

-- ============================================================================
-- Cores
-- ============================================================================

ruleset fetch_error : boolean; corrupt : boolean do

  rule "main core executes"
    pair = PAIR_RUN & !latched &
    core[0].state = CORE_RUN & core[0].arch.pc != PC_END &
    compare_count < COMPARE_SKEW & shadow_count < INPUT_DEPTH &
    (fetch_error -> (faults < FAULT_BUDGET & core[0].arch.pc != PC_TRAP)) &
    (corrupt -> faults + (fetch_error ? 1 : 0) < FAULT_BUDGET) &
    (fetch_error | core[0].arch.pc = PC_ADD | core[0].arch.pc = PC_TRAP |
     sb_count < SB_DEPTH)
  ==>
  var m : message_t;
  begin
    if fetch_error then
      take_fault();
    end;
    push_shadow_input(IN_FETCH, fetch_error, 0);
    execute(core[0], fetch_error, m);
    if corrupt then
      take_fault();
      m.bad := true;
    end;
    if m.kind != MSG_RETIRE then
      sb_allocate(m);
    end;
    push_compare(m);
  end;

end;

ruleset corrupt : boolean do

  rule "main core completes its load"
    core[0].state = CORE_WAIT_LOAD & load_rsp_valid &
    compare_count < COMPARE_SKEW & shadow_count < INPUT_DEPTH &
    (corrupt -> faults < FAULT_BUDGET)
  ==>
  var m : message_t;
  begin
    push_shadow_input(IN_LOAD, load_rsp.failed, load_rsp.value);
    complete_load(core[0], load_rsp, m);
    load_rsp_valid := false;
    undefine load_rsp;
    if corrupt then
      take_fault();
      m.bad := true;
    end;
    push_compare(m);
  end;

  rule "shadow core executes"
    core[1].state = CORE_RUN & core[1].arch.pc != PC_END &
    shadow_count > 0 & (corrupt -> faults < FAULT_BUDGET)
  ==>
  var m : message_t;
  begin
    assert shadow_input[0].kind = IN_FETCH "shadow core got a load response while fetching";
    execute(core[1], shadow_input[0].failed, m);
    pop_shadow_input();
    if corrupt then
      take_fault();
      m.bad := true;
    end;
    compare(m);
  end;

  rule "shadow core completes its load"
    core[1].state = CORE_WAIT_LOAD & shadow_count > 0 &
    (corrupt -> faults < FAULT_BUDGET)
  ==>
  var m : message_t;
  begin
    assert shadow_input[0].kind = IN_LOAD "shadow core got a fetch while waiting for its load";
    complete_load(core[1], shadow_input[0], m);
    pop_shadow_input();
    if corrupt then
      take_fault();
      m.bad := true;
    end;
    compare(m);
  end;

end;

-- The fetch channel is compared too. A fault there can latch a mismatch in
-- any cycle of RUN, also while the main core waits for its load.
rule "fetch request mismatch"
  pair = PAIR_RUN & !latched & faults < FAULT_BUDGET &
  core[0].state != CORE_DONE
==>
begin
  take_fault();
  latched := true;
end;

ruleset role : role_t do
  rule "core reaches the end"
    core[role].state = CORE_RUN & core[role].arch.pc = PC_END
  ==>
  begin
    core[role].state := CORE_DONE;
  end;
end;

-- ============================================================================
-- Store buffer and AXI
-- ============================================================================

rule "store issues on AW and W"
  !write_busy & sb_count > 0 & !sb[0].load & sb[0].state = SB_VERIFIED
==>
begin
  assert !sb[0].bad "unverified store data reached AW";
  stores_written := stores_written + 1;
  assert stores_written <= 1 "store written twice";
  sb[0].state := SB_ISSUED;
  write_busy := true;
end;

ruleset failed : boolean do
  rule "write response"
    write_busy & (failed -> faults < FAULT_BUDGET)
  ==>
  begin
    if failed then
      take_fault();
    end;
    assert sb_count > 0 & !sb[0].load & sb[0].state = SB_ISSUED "write response with no store issued";
    sb_remove(0);
    write_busy := false;
  end;
end;

ruleset index : 0..SB_DEPTH-1 do
  rule "device load leaves the store buffer"
    pair = PAIR_RUN & !latched & index < sb_count &
    sb[index].load & sb[index].state = SB_VERIFIED &
    !older_store_pending(index) & !read_busy & !load_rsp_valid
  ==>
  begin
    if slot.state = SLOT_FREE then
      assert golden.pc = sb[index].pc "replay slot records a PC other than the load's";
      assert device_reads = 0 "device load read twice";
      device_reads := device_reads + 1;
      slot.state    := SLOT_WAIT;
      slot.pc       := golden.pc;
      slot.armed    := false;
      slot.answered := false;
      sb[index].state := SB_ISSUED;
      read_busy := true;
    else
      assert slot.state = SLOT_FULL & slot.armed & !slot.answered
        "device load meets a replay slot that is not waiting for it";
      load_rsp.kind  := IN_LOAD;
      load_rsp.value := slot.value;
      load_rsp.failed := SLOT_KEEPS_ERROR & slot.failed;
      load_rsp_valid := true;
      slot.answered  := true;
      sb_remove(index);
    end;
  end;
end;

ruleset failed : boolean do
  rule "read response"
    read_busy & (failed -> faults < FAULT_BUDGET)
  ==>
  var index : 0..SB_DEPTH;
  begin
    if failed then
      take_fault();
    end;
    read_busy    := false;
    device_value := device_reads;
    device_error := failed;
    assert slot.state = SLOT_WAIT "read response with no load in the replay slot";
    slot.state := SLOT_FULL;
    slot.value := device_value;
    slot.failed := failed;

    index := SB_DEPTH;
    for i : 0..SB_DEPTH-1 do
      if i < sb_count then
        if sb[i].load & sb[i].state = SB_ISSUED then
          index := i;
        end;
      end;
    end;
    assert index < SB_DEPTH "read response with no issued load";
    sb_remove(index);

    -- A fenced pair keeps the data in the slot only
    if pair = PAIR_RUN then
      load_rsp.kind  := IN_LOAD;
      load_rsp.value := device_value;
      load_rsp.failed := failed;
      load_rsp_valid := true;
    end;
  end;
end;

-- ============================================================================
-- Pair controller
-- ============================================================================

rule "fence"
  latched & pair = PAIR_RUN
==>
var index : 0..SB_DEPTH;
begin
  pair := PAIR_DRAIN;
  for r : role_t do
    undefine core[r];
    core[r].state := CORE_RESET;
  end;
  undefine compare_queue;
  compare_count := 0;
  undefine shadow_input;
  shadow_count := 0;
  undefine load_rsp;
  load_rsp_valid := false;

  -- Drop uncompared entries and unissued loads, newest first
  for i := SB_DEPTH-1 to 0 by -1 do
    if i < sb_count then
      if sb[i].state = SB_UNCOMPARED |
         (DROP_UNISSUED & sb[i].load & sb[i].state = SB_VERIFIED) then
        sb_remove(i);
      end;
    end;
  end;
end;

rule "drain complete"
  pair = PAIR_DRAIN & !read_busy & !write_busy & sb_count = 0
==>
begin
  if held_request | retry = RETRY_LIMIT then
    pair := PAIR_HELD;
  else
    assert golden = reference "golden state differs from the last committed state";
    for r : role_t do
      core[r].state := CORE_RUN;
      core[r].arch  := golden;
    end;
    retry   := retry + 1;
    latched := false;
    if slot.state != SLOT_FREE then
      slot.armed    := true;
      slot.answered := false;
    end;
    pair := PAIR_RUN;
  end;
end;

-- ============================================================================
-- End of run
-- ============================================================================

function run_finished() : boolean;
begin
  return pair = PAIR_RUN & !latched &
         core[0].state = CORE_DONE & core[1].state = CORE_DONE &
         sb_count = 0 & !read_busy & !write_busy & compare_count = 0;
end;

rule "run finished"
  run_finished() | pair = PAIR_HELD
==>
begin
  if pair != PAIR_HELD then
    assert stores_written = 1 "verified store not written exactly once";
    assert device_reads = 1 "device load not read exactly once";
    assert golden.pc = PC_END & golden = reference "final golden state wrong";
  end;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  for r : role_t do
    core[r].state     := CORE_RUN;
    core[r].arch.pc   := PC_STORE;
    core[r].arch.r1   := 0;
    core[r].arch.r2   := 0;
    core[r].arch.mepc := 0;
  end;
  golden        := core[0].arch;
  reference     := core[0].arch;
  undefine shadow_input;
  shadow_count  := 0;
  undefine load_rsp;
  load_rsp_valid := false;
  undefine compare_queue;
  compare_count := 0;
  latched       := false;
  held_request  := false;
  undefine sb;
  sb_count      := 0;
  free_slot();
  read_busy     := false;
  write_busy    := false;
  pair          := PAIR_RUN;
  retry         := 0;
  faults        := 0;
  device_reads  := 0;
  device_value  := 0;
  device_error  := false;
  stores_written := 0;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "shadow inputs arrive in the order it needs them"
  shadow_count > 0 & core[1].state = CORE_WAIT_LOAD -> shadow_input[0].kind = IN_LOAD;

invariant "no device load read twice"
  device_reads <= 1;

liveness "every run ends finished or held"
  run_finished() | pair = PAIR_HELD;

cover "replayed load answered from the slot"
  slot.state = SLOT_FULL & slot.answered;

cover "device load waits for an older store"
  sb_count = 2 & !sb[0].load & sb[1].load & sb[1].state = SB_VERIFIED;

cover "held after a commit at the slot PC"
  held_request & pair = PAIR_HELD;

cover "second rollback"
  retry = RETRY_LIMIT & pair = PAIR_RUN & faults = FAULT_BUDGET;

cover "load error replayed"
  slot.state = SLOT_FULL & slot.failed & slot.armed;
