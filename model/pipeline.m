-- ============================================================================
-- pipeline.m : compare, commit and store pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Constants
-- ============================================================================

const
  FAULT_BUDGET   : 2;
  SB_DEPTH       : 2;
  CQ_DEPTH       : 2;
  -- Golden words streamed in RESTORE, one per cycle: the PC, then r1. The
  -- real restore sends 81; the comparator needs at least the skew.
  RESTORE_WORDS : 2;
  WORD_PC       : 0;
  WORD_R1       : 1;

  -- Program: three stores, a two-record instruction, two device loads, the
  -- end. Each load goes out with the final record of the instruction before.
  I_STORE_A : 0;
  I_STORE_B : 1;
  I_STORE_C : 2;
  I_CSR     : 3;
  I_LOAD_A  : 4;
  I_LOAD_B  : 5;
  I_END     : 6;
  RECORDS   : 7;

  -- Rules as specified
  SLOT_AT_COMPARE   : true;
  STORE_WITH_RECORD : true;
  DROP_UNISSUED     : true;

-- ============================================================================
-- Types
-- ============================================================================

type
  instr_t   : 0..6;
  value_t   : 0..3;
  sub_t     : 0..1;
  record_t  : 0..RECORDS;
  restore_t : 0..RESTORE_WORDS-1;

  pair_state_e : enum { PAIR_RUN, PAIR_DRAIN, PAIR_RESTORE };
  sb_state_e   : enum { SB_UNCOMPARED, SB_VERIFIED, SB_ISSUED };
  slot_state_e : enum { SLOT_FREE, SLOT_WAIT, SLOT_FULL };

  data_req_t : record
    valid : boolean;
    load  : boolean;
    instr : instr_t;
    data  : value_t;
  end;

  retire_t : record
    valid : boolean;
    instr : instr_t;
    sub   : sub_t;
    last  : boolean;
    next  : instr_t;
    value : value_t;
  end;

  out_t : record
    data   : data_req_t;
    retire : retire_t;
  end;

  delayed_t : record
    out      : out_t;
    accepted : boolean;
  end;

  in_t : record
    rst_n      : boolean;
    data_ready : boolean;
    rsp_valid  : boolean;
    rsp_value  : value_t;
    restore_valid  : boolean;
    restore_target : restore_t;
    restore_pc     : instr_t;
    restore_r1     : value_t;
  end;

  core_t : record
    running     : boolean;
    pc          : instr_t;
    sub         : sub_t;
    load_sent   : boolean;
    have_rsp    : boolean;
    record_sent : boolean;
    r1          : value_t;
  end;

  sb_entry_t : record
    state : sb_state_e;
    load  : boolean;
    instr : instr_t;
    data  : value_t;
  end;

  cq_entry_t : record
    rec       : retire_t;
    committed : boolean;
  end;

  slot_t : record
    state    : slot_state_e;
    pc       : instr_t;
    value    : value_t;
    armed    : boolean;
    answered : boolean;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  core          : array [0..1] of core_t;
  input_delay   : array [0..1] of in_t;
  main_delay    : array [0..2] of delayed_t;
  shadow_q      : out_t;
  shadow_fault  : boolean;

  pair          : pair_state_e;
  restore_count : restore_t;
  latched       : boolean;

  sb            : array [0..SB_DEPTH-1] of sb_entry_t;
  sb_count      : 0..SB_DEPTH;
  cq            : array [0..CQ_DEPTH-1] of cq_entry_t;
  cq_count      : 0..CQ_DEPTH;

  compare_next  : instr_t;
  golden_next   : instr_t;
  golden_r1     : value_t;

  slot          : slot_t;
  read_busy     : boolean;
  rsp_valid     : boolean;
  rsp_value     : value_t;

  faults        : 0..FAULT_BUDGET;
  trace_count   : record_t;
  device_reads  : array [instr_t] of 0..2;
  written       : array [instr_t] of boolean;

-- ============================================================================
-- Program and reference
-- ============================================================================

function is_store(i : instr_t) : boolean;
begin
  return i = I_STORE_A | i = I_STORE_B | i = I_STORE_C;
end;

function store_value(i : instr_t) : value_t;
begin
  return i + 1;
end;

function is_load(i : instr_t) : boolean;
begin
  return i = I_LOAD_A | i = I_LOAD_B;
end;

-- Each device register reads as its own value
function device_value(i : instr_t) : value_t;
begin
  return i - 3;
end;

-- Records of the program in order, as (instruction, sub-record)
function expected_instr(n : 0..RECORDS-1) : instr_t;
begin
  switch n
  case 0: return I_STORE_A;
  case 1: return I_STORE_B;
  case 2: return I_STORE_C;
  case 3: return I_CSR;
  case 4: return I_CSR;
  case 5: return I_LOAD_A;
  else return I_LOAD_B;
  end;
end;

function expected_sub(n : 0..RECORDS-1) : sub_t;
begin
  if n = 4 then
    return 1;
  end;
  return 0;
end;

-- r1 after the first n records, written by the last committed load
function expected_r1(n : record_t) : value_t;
begin
  if n >= 7 then
    return device_value(I_LOAD_B);
  elsif n >= 6 then
    return device_value(I_LOAD_A);
  end;
  return 0;
end;

-- Next PC after the first n records
function expected_next(n : record_t) : instr_t;
begin
  switch n
  case 0: return I_STORE_A;
  case 1: return I_STORE_B;
  case 2: return I_STORE_C;
  case 3: return I_CSR;
  case 4: return I_CSR;
  case 5: return I_LOAD_A;
  case 6: return I_LOAD_B;
  else return I_END;
  end;
end;

-- ============================================================================
-- Core model
-- ============================================================================

procedure set_retire(var o : out_t; instr : instr_t; sub : sub_t; last : boolean;
                     next : instr_t; value : value_t);
begin
  o.retire.valid := true;
  o.retire.instr := instr;
  o.retire.sub   := sub;
  o.retire.last  := last;
  o.retire.next  := next;
  o.retire.value := value;
end;

procedure set_data(var o : out_t; load : boolean; instr : instr_t; data : value_t);
begin
  o.data.valid := true;
  o.data.load  := load;
  o.data.instr := instr;
  o.data.data  := data;
end;

function core_output(c : core_t; i : in_t) : out_t;
var o : out_t;
begin
  undefine o;
  o.data.valid   := false;
  o.retire.valid := false;
  if !i.rst_n | !c.running then
    return o;
  end;

  switch c.pc
  case I_STORE_A, I_STORE_B, I_STORE_C:
    set_data(o, false, c.pc, store_value(c.pc));
    if STORE_WITH_RECORD then
      if i.data_ready then
        set_retire(o, c.pc, 0, true, c.pc + 1, 0);
      end;
    else
      if !c.record_sent then
        set_retire(o, c.pc, 0, true, c.pc + 1, 0);
      end;
    end;
  case I_CSR:
    if c.sub = 0 then
      set_retire(o, I_CSR, 0, false, 0, 1);
    else
      -- The load goes out with the last older record
      set_retire(o, I_CSR, 1, true, I_LOAD_A, 2);
      set_data(o, true, I_LOAD_A, 0);
    end;
  case I_LOAD_A, I_LOAD_B:
    if !c.load_sent then
      set_data(o, true, c.pc, 0);
    elsif c.have_rsp then
      set_retire(o, c.pc, 0, true, c.pc + 1, c.r1);
      if c.pc = I_LOAD_A then
        set_data(o, true, I_LOAD_B, 0);
      end;
    end;
  case I_END:
  end;
  return o;
end;

procedure core_step(var c : core_t; i : in_t);
begin
  if !i.rst_n then
    -- A core in reset keeps its state except for the golden words it receives
    if i.restore_valid then
      if i.restore_target = WORD_PC then
        c.pc := i.restore_pc;
      else
        c.r1 := i.restore_r1;
      end;
    end;
    c.running     := false;
    c.sub         := 0;
    c.load_sent   := false;
    c.have_rsp    := false;
    c.record_sent := false;
    return;
  end;
  if !c.running then
    assert c.pc = expected_next(trace_count) & c.r1 = expected_r1(trace_count)
      "core leaves reset with a state other than the last commit's";
    c.running := true;
    return;
  end;

  switch c.pc
  case I_STORE_A, I_STORE_B, I_STORE_C:
    if i.data_ready then
      c.pc := c.pc + 1;
      c.record_sent := false;
    elsif !STORE_WITH_RECORD then
      c.record_sent := true;
    end;
  case I_CSR:
    if c.sub = 0 then
      c.sub := 1;
    else
      c.sub := 0;
      c.pc := I_LOAD_A;
      c.load_sent := i.data_ready;
    end;
  case I_LOAD_A, I_LOAD_B:
    if !c.load_sent then
      c.load_sent := i.data_ready;
    elsif !c.have_rsp then
      if i.rsp_valid then
        c.have_rsp := true;
        c.r1 := i.rsp_value;
      end;
    else
      c.have_rsp := false;
      c.load_sent := c.pc = I_LOAD_A & i.data_ready;
      c.pc := c.pc + 1;
    end;
  case I_END:
  end;
end;

-- ============================================================================
-- Comparator
-- ============================================================================

function outputs_equal(a : out_t; b : out_t) : boolean;
begin
  if a.data.valid != b.data.valid | a.retire.valid != b.retire.valid then
    return false;
  end;
  if a.data.valid then
    if a.data.load != b.data.load | a.data.instr != b.data.instr |
       a.data.data != b.data.data then
      return false;
    end;
  end;
  if a.retire.valid then
    if a.retire.instr != b.retire.instr | a.retire.sub != b.retire.sub |
       a.retire.last != b.retire.last | a.retire.next != b.retire.next |
       a.retire.value != b.retire.value then
      return false;
    end;
  end;
  return true;
end;

procedure clear_compare();
begin
  for i : 0..2 do
    undefine main_delay[i];
    main_delay[i].out.data.valid   := false;
    main_delay[i].out.retire.valid := false;
    main_delay[i].accepted         := false;
  end;
  undefine shadow_q;
  shadow_q.data.valid   := false;
  shadow_q.retire.valid := false;
  shadow_fault := false;
end;

-- ============================================================================
-- Store buffer, commit queue and replay slot
-- ============================================================================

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

procedure cq_pop();
begin
  for i : 0..CQ_DEPTH-2 do
    cq[i] := cq[i + 1];
  end;
  undefine cq[CQ_DEPTH-1];
  cq_count := cq_count - 1;
end;

procedure free_slot();
begin
  undefine slot;
  slot.state := SLOT_FREE;
end;

-- A committed final record with the slot's PC frees it
procedure slot_commit(pc : instr_t);
begin
  if slot.state != SLOT_FREE & slot.pc = pc then
    assert !slot.armed | slot.answered "replay slot freed before the replayed load";
    free_slot();
  end;
end;

procedure release(r : retire_t);
begin
  assert trace_count < RECORDS "verified retire stream longer than the program";
  assert r.instr = expected_instr(trace_count) & r.sub = expected_sub(trace_count)
    "verified retire stream out of program order";
  if is_load(r.instr) then
    assert device_reads[r.instr] = 1 & r.value = device_value(r.instr)
      "load committed with a wrong value";
    golden_r1 := r.value;
  end;
  trace_count := trace_count + 1;
  if r.last then
    golden_next := r.next;
    if !SLOT_AT_COMPARE then
      slot_commit(r.instr);
    end;
  end;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================

ruleset fault : boolean; write_done : boolean; read_done : boolean do
rule "clock"
  (fault -> (faults < FAULT_BUDGET & pair = PAIR_RUN)) &
  (write_done -> exists i : 0..SB_DEPTH-1 do
                   i < sb_count & !sb[i].load & sb[i].state = SB_ISSUED end) &
  (read_done -> read_busy)
==>
var
  in_main    : in_t;
  in_shadow  : in_t;
  out_main   : out_t;
  out_shadow : out_t;
  mismatch   : boolean;
  clean      : boolean;
  accepted   : boolean;
  compared   : delayed_t;
  index      : 0..SB_DEPTH;
  blocked    : boolean;
begin
  -- Compare of main output t-3 with shadow output t-1
  compared := main_delay[2];
  mismatch := pair = PAIR_RUN & (shadow_fault | !outputs_equal(compared.out, shadow_q));
  clean    := pair = PAIR_RUN & !mismatch & !latched;
  assert !mismatch | shadow_fault "mismatch with no fault injected";

  -- Core inputs
  in_main.rst_n      := pair = PAIR_RUN;
  in_main.data_ready := pair = PAIR_RUN & !latched & !mismatch & sb_count < SB_DEPTH;
  in_main.rsp_valid  := rsp_valid;
  in_main.rsp_value  := rsp_valid ? rsp_value : 0;
  in_main.restore_valid  := pair = PAIR_RESTORE;
  in_main.restore_target := restore_count;
  in_main.restore_pc     := golden_next;
  in_main.restore_r1     := golden_r1;
  in_shadow := input_delay[1];

  out_main   := core_output(core[0], in_main);
  out_shadow := core_output(core[1], in_shadow);
  accepted   := out_main.data.valid & in_main.data_ready;

  -- Commit queue release, one record per cycle
  if cq_count > 0 then
    if cq[0].committed then
      release(cq[0].rec);
      cq_pop();
    end;
  end;

  -- Write response
  if write_done then
    index := SB_DEPTH;
    for i := SB_DEPTH-1 to 0 by -1 do
      if i < sb_count then
        if !sb[i].load & sb[i].state = SB_ISSUED then
          index := i;
        end;
      end;
    end;
    sb_remove(index);
  end;

  -- Device read response
  rsp_valid := false;
  undefine rsp_value;
  if read_done then
    read_busy := false;
    assert slot.state = SLOT_WAIT "read response with no load in the replay slot";
    slot.state := SLOT_FULL;
    slot.value := device_value(slot.pc);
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
    if pair = PAIR_RUN then
      rsp_valid := true;
      rsp_value := device_value(slot.pc);
    end;
  end;

  -- Store issue, in program order
  blocked := false;
  for i : 0..SB_DEPTH-1 do
    if i < sb_count & !blocked then
      if !sb[i].load & sb[i].state != SB_ISSUED then
        blocked := true;
        if sb[i].state = SB_VERIFIED then
          assert sb[i].instr < compare_next "store written before its record committed";
          assert !written[sb[i].instr] "store written twice";
          assert sb[i].data = store_value(sb[i].instr) "store written with wrong data";
          written[sb[i].instr] := true;
          sb[i].state := SB_ISSUED;
        end;
      end;
    end;
  end;

  -- Device load issue
  if pair = PAIR_RUN & !latched & !mismatch & !read_busy & !rsp_valid then
    blocked := false;
    for i : 0..SB_DEPTH-1 do
      if i < sb_count & !blocked then
        if !sb[i].load then
          blocked := true;
        elsif sb[i].state = SB_VERIFIED then
          blocked := true;
          if slot.state = SLOT_FREE then
            assert device_reads[sb[i].instr] = 0 "device load read twice";
            device_reads[sb[i].instr] := 1;
            slot.state    := SLOT_WAIT;
            slot.pc       := SLOT_AT_COMPARE ? compare_next : golden_next;
            slot.armed    := false;
            slot.answered := false;
            assert slot.pc = sb[i].instr "replay slot records a PC other than the load's";
            sb[i].state := SB_ISSUED;
            read_busy   := true;
          else
            assert slot.state = SLOT_FULL & slot.armed & !slot.answered &
                   slot.pc = sb[i].instr
              "device load meets a replay slot that is not waiting for it";
            slot.answered := true;
            rsp_valid := true;
            rsp_value := slot.value;
            sb_remove(i);
          end;
        end;
      end;
    end;
  end;

  -- Accept the compared cycle
  if clean then
    if compared.accepted then
      index := SB_DEPTH;
      for i := SB_DEPTH-1 to 0 by -1 do
        if i < sb_count then
          if sb[i].state = SB_UNCOMPARED then
            index := i;
          end;
        end;
      end;
      assert index < SB_DEPTH "compared data request has no store buffer entry";
      assert sb[index].instr = compared.out.data.instr "store buffer entry out of order";
      sb[index].state := SB_VERIFIED;
    end;
    if compared.out.retire.valid then
      assert cq_count < CQ_DEPTH "commit queue overflow";
      cq[cq_count].rec       := compared.out.retire;
      cq[cq_count].committed := false;
      cq_count := cq_count + 1;
      if compared.out.retire.last then
        for i : 0..CQ_DEPTH-1 do
          if i < cq_count then
            cq[i].committed := true;
          end;
        end;
        assert compared.out.retire.instr = compare_next "commit out of program order";
        compare_next := compared.out.retire.next;
        if SLOT_AT_COMPARE then
          slot_commit(compared.out.retire.instr);
        end;
      end;
    end;
  end;

  -- Allocation
  if accepted then
    assert sb_count < SB_DEPTH "store buffer overflow";
    sb[sb_count].state := SB_UNCOMPARED;
    sb[sb_count].load  := out_main.data.load;
    sb[sb_count].instr := out_main.data.instr;
    sb[sb_count].data  := out_main.data.data;
    sb_count := sb_count + 1;
  end;

  -- Delay lines
  main_delay[2] := main_delay[1];
  main_delay[1] := main_delay[0];
  main_delay[0].out      := out_main;
  main_delay[0].accepted := accepted;
  shadow_q     := out_shadow;
  shadow_fault := fault;
  if fault then
    faults := faults + 1;
  end;
  input_delay[1] := input_delay[0];
  input_delay[0] := in_main;

  core_step(core[0], in_main);
  core_step(core[1], in_shadow);

  -- Pair controller
  switch pair
  case PAIR_RUN:
    if mismatch then
      latched := true;
      pair := PAIR_DRAIN;
      clear_compare();
      for i := SB_DEPTH-1 to 0 by -1 do
        if i < sb_count then
          if sb[i].state = SB_UNCOMPARED |
             (DROP_UNISSUED & sb[i].load & sb[i].state = SB_VERIFIED) then
            sb_remove(i);
          end;
        end;
      end;
      for i := CQ_DEPTH-1 to 0 by -1 do
        if i < cq_count then
          if !cq[i].committed then
            undefine cq[i];
            cq_count := cq_count - 1;
          end;
        end;
      end;
    end;
  case PAIR_DRAIN:
    if !read_busy & sb_count = 0 & cq_count = 0 then
      assert golden_next = compare_next "golden state lags the commit point after the drain";
      assert golden_next = expected_next(trace_count) "restore point is not the last commit";
      pair := PAIR_RESTORE;
      restore_count := 0;
    end;
  case PAIR_RESTORE:
    if restore_count + 1 = RESTORE_WORDS then
      pair    := PAIR_RUN;
      latched := false;
      clear_compare();
      if slot.state != SLOT_FREE then
        slot.armed    := true;
        slot.answered := false;
      end;
    else
      restore_count := restore_count + 1;
    end;
  end;
end;
end;

-- ============================================================================
-- End of run
-- ============================================================================

function run_finished() : boolean;
begin
  return pair = PAIR_RUN & core[0].running & core[1].running &
         core[0].pc = I_END & core[1].pc = I_END &
         sb_count = 0 & cq_count = 0 & !read_busy & !rsp_valid &
         !main_delay[0].out.retire.valid & !main_delay[1].out.retire.valid &
         !main_delay[2].out.retire.valid;
end;

rule "run finished"
  run_finished()
==>
begin
  assert trace_count = RECORDS "verified retire stream incomplete";
  assert written[I_STORE_A] & written[I_STORE_B] & written[I_STORE_C]
    "verified store never written";
  assert device_reads[I_LOAD_A] = 1 & device_reads[I_LOAD_B] = 1
    "device load not read exactly once";
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate
begin
  -- Leaving reset: the shadow sees rst_n rise two cycles after the main core
  for r : 0..1 do
    core[r].running     := false;
    core[r].pc          := I_STORE_A;
    core[r].sub         := 0;
    core[r].load_sent   := false;
    core[r].have_rsp    := false;
    core[r].record_sent := false;
    core[r].r1          := 0;
  end;
  for i : 0..1 do
    input_delay[i].rst_n      := false;
    input_delay[i].data_ready := false;
    input_delay[i].rsp_valid  := false;
    input_delay[i].rsp_value  := 0;
    input_delay[i].restore_valid  := false;
    input_delay[i].restore_target := WORD_PC;
    input_delay[i].restore_pc     := I_STORE_A;
    input_delay[i].restore_r1     := 0;
  end;
  clear_compare();
  pair          := PAIR_RUN;
  restore_count := 0;
  latched       := false;
  undefine sb;
  sb_count      := 0;
  undefine cq;
  cq_count      := 0;
  compare_next  := I_STORE_A;
  golden_next   := I_STORE_A;
  golden_r1     := 0;
  free_slot();
  read_busy     := false;
  rsp_valid     := false;
  undefine rsp_value;
  faults        := 0;
  trace_count   := 0;
  for i : instr_t do
    written[i]      := false;
    device_reads[i] := 0;
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

liveness "every run ends"
  run_finished();

cover "store waits for a full buffer"
  sb_count = SB_DEPTH & core[0].running & is_store(core[0].pc) & pair = PAIR_RUN;

cover "device load waits for an older store"
  sb_count = 2 & !sb[0].load & sb[1].load & sb[1].state = SB_VERIFIED;

cover "load issued behind a two-record commit"
  read_busy & cq_count > 0;

cover "replayed load answered from the slot"
  slot.state = SLOT_FULL & slot.answered;

cover "second device load issued"
  read_busy & slot.pc = I_LOAD_B;

cover "fence while a verified store waits"
  pair = PAIR_DRAIN & sb_count > 0;

cover "restore of r1 written by a committed load"
  pair = PAIR_RESTORE & restore_count = WORD_R1 & golden_r1 != 0;
