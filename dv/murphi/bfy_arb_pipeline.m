-- Arbitration pipeline, cycle by cycle

const
  NUM_REQ: 2;
  BANKS_PER_REQ: 2;
  NUM_BANK: 4;
  NUM_GROUP: 2;
  NUM_PHASE: 4;

  -- The tFAW window holds two ACTs here, because two requestors never fit a
  -- fifth ACT into a short window.
  FAW_ACTS: 2;

  -- rank constraints in DRAM clocks
  T_RRD_S: 4;
  T_RRD_L: 6;
  T_FAW: 17;
  T_CCD_S: 4;
  T_CCD_L: 6;
  T_RTW: 7;
  T_WTR_S: 5;
  T_WTR_L: 10;

  -- own-bank constraints in DRAM clocks
  T_RCD: 6;
  T_RP: 6;
  T_RAS: 9;
  T_RTP: 5;
  T_WREC: 7;

  SLOT_BOUND: 10;

  -- checker history saturates once no constraint can bind
  ACT_CAP: T_RAS + NUM_PHASE;
  PRE_CAP: T_RP + NUM_PHASE;
  RD_CAP: T_RTW + NUM_PHASE;
  WR_CAP: T_WTR_L + NUM_PHASE;
  FAW_CAP: T_FAW + NUM_PHASE;

type
  req_t: 0..NUM_REQ-1;
  req_or_none_t: 0..NUM_REQ;
  bank_t: 0..NUM_BANK-1;
  group_t: 0..NUM_GROUP-1;
  phase_t: 0..NUM_PHASE-1;
  phase_or_none_t: 0..NUM_PHASE;
  remain_t: 0..T_FAW+NUM_PHASE-1;
  age_t: 0..FAW_CAP;
  wait_t: 0..SLOT_BOUND;
  cooldown_t: 0..2;
  cmd_t: enum { CMD_PRE, CMD_ACT, CMD_RD, CMD_WR };
  kind_t: enum { KIND_ACT, KIND_CAS, KIND_PRE };
  vector_t: array [phase_t] of boolean;

  -- none, or one of local bank, row hit and direction
  offer_t: 0..BANKS_PER_REQ*2*2;

  gen_t: record
    active: boolean;
    bank: bank_t;
    hit: boolean;
    write: boolean;
    cooldown: cooldown_t;
  end;

  slot_t: record
    valid: boolean;
    cmd: cmd_t;
    bank: bank_t;
    fresh: boolean;
    enter_phase: phase_t;
    wait: wait_t;
  end;

  issue_t: record
    valid: boolean;
    req: req_t;
    cmd: cmd_t;
    bank: bank_t;
  end;

  -- remaining clocks from phase 0 of the placement cycle
  bank_timer_t: record
    open: boolean;
    act_remain: remain_t;
    cas_remain: remain_t;
    pre_remain: remain_t;
  end;

  -- clocks from each command to phase 0 of the DFI cycle checked next
  bank_history_t: record
    act_age: age_t;
    pre_age: age_t;
    rd_age: age_t;
    wr_age: age_t;
  end;

var
  gen: array [req_t] of gen_t;
  slot: array [req_t] of slot_t;
  older: array [req_t] of array [req_t] of boolean;
  issue: array [phase_t] of issue_t;
  bank: array [bank_t] of bank_timer_t;

  -- rank tracker
  act_any_remain: remain_t;
  act_group_remain: array [group_t] of remain_t;
  faw_remain: array [0..FAW_ACTS-1] of remain_t;
  cas_any_remain: remain_t;
  cas_group_remain: array [group_t] of remain_t;
  rd_to_wr_remain: remain_t;
  wr_to_rd_any_remain: remain_t;
  wr_to_rd_group_remain: array [group_t] of remain_t;

  -- checker on DFI, kept apart from the trackers
  history: array [bank_t] of bank_history_t;
  act_history: array [0..FAW_ACTS-1] of age_t;
  tie_first: req_t;
  entry_gap: array [req_t] of 0..1;

-- helpers

function owner(b: bank_t): req_t;
begin
  return b / BANKS_PER_REQ;
end;

function group_of(b: bank_t): group_t;
begin
  return b % NUM_GROUP;
end;

function other(r: req_t): req_t;
begin
  return NUM_REQ - 1 - r;
end;

function kind_of(c: cmd_t): kind_t;
begin
  switch c
  case CMD_ACT: return KIND_ACT;
  case CMD_PRE: return KIND_PRE;
  else return KIND_CAS;
  endswitch;
end;

function advance(a: remain_t): remain_t;
begin
  if a > NUM_PHASE then return a - NUM_PHASE; else return 0; endif;
end;

function aged(a: age_t; cap: age_t): age_t;
begin
  if a + NUM_PHASE > cap then return cap; else return a + NUM_PHASE; endif;
end;

function raise(current: remain_t; value: remain_t): remain_t;
begin
  if value > current then return value; else return current; endif;
end;

-- phase vectors of the trackers

function vector_of(remain: remain_t): vector_t;
var v: vector_t;
begin
  for p: phase_t do v[p] := remain <= p; endfor;
  return v;
end;

function rank_vector(c: cmd_t; b: bank_t): vector_t;
var v: vector_t;
var limit: remain_t;
begin
  limit := 0;
  switch c
  case CMD_ACT:
    limit := raise(act_any_remain, act_group_remain[group_of(b)]);
    limit := raise(limit, faw_remain[FAW_ACTS-1]);
  case CMD_RD:
    limit := raise(cas_any_remain, cas_group_remain[group_of(b)]);
    limit := raise(limit, wr_to_rd_any_remain);
    limit := raise(limit, wr_to_rd_group_remain[group_of(b)]);
  case CMD_WR:
    limit := raise(cas_any_remain, cas_group_remain[group_of(b)]);
    limit := raise(limit, rd_to_wr_remain);
  else
  endswitch;
  return vector_of(limit);
end;

function bank_vector(b: bank_t; c: cmd_t): vector_t;
begin
  switch c
  case CMD_ACT: return vector_of(bank[b].act_remain);
  case CMD_PRE: return vector_of(bank[b].pre_remain);
  else return vector_of(bank[b].cas_remain);
  endswitch;
end;

function any_phase(v: vector_t): boolean;
begin
  return exists p: phase_t do v[p] endexists;
end;

function first_phase(v: vector_t): phase_or_none_t;
begin
  for p: phase_t do
    if v[p] then return p; endif;
  endfor;
  return NUM_PHASE;
end;

-- generator

function next_cmd(r: req_t): cmd_t;
begin
  if !bank[gen[r].bank].open then
    return CMD_ACT;
  elsif gen[r].hit then
    if gen[r].write then return CMD_WR; else return CMD_RD; endif;
  else
    return CMD_PRE;
  endif;
end;

procedure enter(r: req_t);
var c: cmd_t;
var v: vector_t;
begin
  c := next_cmd(r);
  v := bank_vector(gen[r].bank, c);
  if any_phase(v) then
    assert entry_gap[r] = 1 "entry before the cycle after the previous command or the start";
    slot[r].valid := true;
    slot[r].cmd := c;
    slot[r].bank := gen[r].bank;
    slot[r].fresh := true;
    slot[r].enter_phase := first_phase(v);
    slot[r].wait := 0;

    -- order after held slots, and by phase then index within the cycle
    for s: req_t do
      if s != r then
        if slot[s].valid & !slot[s].fresh then
          older[s][r] := true;
          older[r][s] := false;
        elsif slot[s].valid then
          older[s][r] := slot[s].enter_phase < slot[r].enter_phase
                         | (slot[s].enter_phase = slot[r].enter_phase & s < r);
          older[r][s] := !older[s][r];
        endif;
      endif;
    endfor;
  endif;
end;

-- arbiter

function legal_vector(r: req_t): vector_t;
var v: vector_t;
begin
  v := rank_vector(slot[r].cmd, slot[r].bank);
  if slot[r].fresh then
    for p: phase_t do
      v[p] := v[p] & p >= slot[r].enter_phase;
    endfor;
  endif;
  return v;
end;

function candidate(k: kind_t): req_or_none_t;
var pick: req_or_none_t;
begin
  pick := NUM_REQ;
  for r: req_t do
    if slot[r].valid & kind_of(slot[r].cmd) = k then
      if pick = NUM_REQ then
        pick := r;
      elsif older[r][pick] then
        pick := r;
      endif;
    endif;
  endfor;
  return pick;
end;

function goes_before(a: req_or_none_t; b: req_or_none_t): boolean;
begin
  if a = NUM_REQ then return false; endif;
  if b = NUM_REQ then return true; endif;
  return older[a][b];
end;

procedure place(r: req_t; p: phase_t);
var c: cmd_t;
var b: bank_t;
var g: group_t;
begin
  c := slot[r].cmd;
  b := slot[r].bank;
  g := group_of(b);
  assert !issue[p].valid "two commands in one DRAM clock";
  issue[p].valid := true;
  issue[p].req := r;
  issue[p].cmd := c;
  issue[p].bank := b;

  -- check same-type order on the checker's own ages
  if slot[other(r)].valid & kind_of(slot[other(r)].cmd) = kind_of(c) & c != CMD_PRE then
    assert slot[other(r)].wait < slot[r].wait
           | (slot[other(r)].wait = slot[r].wait & tie_first = r)
      "command passes an older one of its type";
  endif;

  -- load the rank tracker
  switch c
  case CMD_ACT:
    act_any_remain := raise(act_any_remain, p + T_RRD_S);
    act_group_remain[g] := raise(act_group_remain[g], p + T_RRD_L);
    for i := FAW_ACTS-1 to 1 by -1 do
      faw_remain[i] := faw_remain[i - 1];
    endfor;
    faw_remain[0] := p + T_FAW;
  case CMD_RD, CMD_WR:
    cas_any_remain := raise(cas_any_remain, p + T_CCD_S);
    cas_group_remain[g] := raise(cas_group_remain[g], p + T_CCD_L);
    if c = CMD_RD then
      rd_to_wr_remain := raise(rd_to_wr_remain, p + T_RTW);
    else
      wr_to_rd_any_remain := raise(wr_to_rd_any_remain, p + T_WTR_S);
      wr_to_rd_group_remain[g] := raise(wr_to_rd_group_remain[g], p + T_WTR_L);
    endif;
  else
  endswitch;

  -- load the own-bank timer
  switch c
  case CMD_ACT:
    bank[b].open := true;
    bank[b].cas_remain := p + T_RCD;
    bank[b].pre_remain := p + T_RAS;
    undefine bank[b].act_remain;
  case CMD_PRE:
    bank[b].open := false;
    bank[b].act_remain := p + T_RP;
    undefine bank[b].cas_remain;
    undefine bank[b].pre_remain;
  case CMD_RD:
    bank[b].pre_remain := raise(bank[b].pre_remain, p + T_RTP);
  case CMD_WR:
    bank[b].pre_remain := raise(bank[b].pre_remain, p + T_WREC);
  endswitch;
  if c = CMD_ACT then gen[r].hit := true; endif;

  slot[r].valid := false;
  undefine slot[r].cmd;
  undefine slot[r].bank;
  undefine slot[r].fresh;
  undefine slot[r].enter_phase;
  undefine slot[r].wait;
  for s: req_t do
    older[r][s] := false;
    older[s][r] := false;
  endfor;
  gen[r].cooldown := 2;
end;

procedure place_candidate(r: req_or_none_t; var taken: vector_t);
var v: vector_t;
var p: phase_or_none_t;
begin
  if r != NUM_REQ then
    v := legal_vector(r);
    for q: phase_t do
      v[q] := v[q] & !taken[q];
    endfor;
    p := first_phase(v);
    if p != NUM_PHASE then
      taken[p] := true;
      place(r, p);
    endif;
  endif;
end;

procedure arbitrate();
var act_pick: req_or_none_t;
var cas_pick: req_or_none_t;
var pre_pick: req_or_none_t;
var taken: vector_t;
var first: req_or_none_t;
var second: req_or_none_t;
var third: req_or_none_t;
begin
  act_pick := candidate(KIND_ACT);
  cas_pick := candidate(KIND_CAS);

  -- pick the oldest ACT, RD or WR, and PRE with a legal phase
  pre_pick := candidate(KIND_PRE);
  if pre_pick != NUM_REQ then
    if !any_phase(legal_vector(pre_pick)) then pre_pick := NUM_REQ; endif;
  endif;

  for p: phase_t do taken[p] := false; endfor;

  -- order the three candidates by age
  if goes_before(act_pick, cas_pick) & goes_before(act_pick, pre_pick) then
    first := act_pick;
    if goes_before(cas_pick, pre_pick) then
      second := cas_pick; third := pre_pick;
    else
      second := pre_pick; third := cas_pick;
    endif;
  elsif goes_before(cas_pick, pre_pick) then
    first := cas_pick;
    if goes_before(act_pick, pre_pick) then
      second := act_pick; third := pre_pick;
    else
      second := pre_pick; third := act_pick;
    endif;
  else
    first := pre_pick;
    if goes_before(act_pick, cas_pick) then
      second := act_pick; third := cas_pick;
    else
      second := cas_pick; third := act_pick;
    endif;
  endif;

  place_candidate(first, taken);
  place_candidate(second, taken);
  place_candidate(third, taken);
end;

-- checker on DFI

procedure check_dfi(p: phase_t);
var c: cmd_t;
var b: bank_t;
var g: group_t;
begin
  c := issue[p].cmd;
  b := issue[p].bank;
  g := group_of(b);

  assert owner(b) = issue[p].req "command to a bank outside the partition";

  -- A command with history h lies p + h - 4 clocks before this one.
  switch c
  case CMD_ACT:
    for x: bank_t do
      assert p + history[x].act_age >= NUM_PHASE + T_RRD_S "tRRD_S broken";
      assert group_of(x) != g | p + history[x].act_age >= NUM_PHASE + T_RRD_L "tRRD_L broken";
    endfor;
    assert p + act_history[FAW_ACTS-1] >= NUM_PHASE + T_FAW "tFAW broken";
    assert p + history[b].pre_age >= NUM_PHASE + T_RP "tRP broken";
  case CMD_RD, CMD_WR:
    for x: bank_t do
      assert p + history[x].rd_age >= NUM_PHASE + T_CCD_S
             & p + history[x].wr_age >= NUM_PHASE + T_CCD_S "tCCD_S broken";
      assert group_of(x) != g
             | (p + history[x].rd_age >= NUM_PHASE + T_CCD_L
                & p + history[x].wr_age >= NUM_PHASE + T_CCD_L) "tCCD_L broken";
      if c = CMD_RD then
        assert p + history[x].wr_age >= NUM_PHASE + T_WTR_S "tWTR_S broken";
        assert group_of(x) != g | p + history[x].wr_age >= NUM_PHASE + T_WTR_L "tWTR_L broken";
      else
        assert p + history[x].rd_age >= NUM_PHASE + T_RTW "tRTW broken";
      endif;
    endfor;
    assert p + history[b].act_age >= NUM_PHASE + T_RCD "tRCD broken";
  case CMD_PRE:
    assert p + history[b].act_age >= NUM_PHASE + T_RAS "tRAS broken";
    assert p + history[b].rd_age >= NUM_PHASE + T_RTP "tRTP broken";
    assert p + history[b].wr_age >= NUM_PHASE + T_WREC "write recovery broken";
  endswitch;

  -- record the command at its phase
  switch c
  case CMD_ACT:
    history[b].act_age := NUM_PHASE - p;
    for i := FAW_ACTS-1 to 1 by -1 do
      act_history[i] := act_history[i - 1];
    endfor;
    act_history[0] := NUM_PHASE - p;
  case CMD_PRE:
    history[b].pre_age := NUM_PHASE - p;
  case CMD_RD:
    history[b].rd_age := NUM_PHASE - p;
  case CMD_WR:
    history[b].wr_age := NUM_PHASE - p;
  endswitch;
end;

procedure age_history();
begin
  for b: bank_t do
    history[b].act_age := aged(history[b].act_age, ACT_CAP);
    history[b].pre_age := aged(history[b].pre_age, PRE_CAP);
    history[b].rd_age := aged(history[b].rd_age, RD_CAP);
    history[b].wr_age := aged(history[b].wr_age, WR_CAP);
  endfor;
  for i: 0..FAW_ACTS-1 do
    act_history[i] := aged(act_history[i], FAW_CAP);
  endfor;
end;

procedure count_down();
begin
  act_any_remain := advance(act_any_remain);
  cas_any_remain := advance(cas_any_remain);
  rd_to_wr_remain := advance(rd_to_wr_remain);
  wr_to_rd_any_remain := advance(wr_to_rd_any_remain);
  for g: group_t do
    act_group_remain[g] := advance(act_group_remain[g]);
    cas_group_remain[g] := advance(cas_group_remain[g]);
    wr_to_rd_group_remain[g] := advance(wr_to_rd_group_remain[g]);
  endfor;
  for i: 0..FAW_ACTS-1 do
    faw_remain[i] := advance(faw_remain[i]);
  endfor;
  for b: bank_t do
    if bank[b].open then
      bank[b].cas_remain := advance(bank[b].cas_remain);
      bank[b].pre_remain := advance(bank[b].pre_remain);
    else
      bank[b].act_remain := advance(bank[b].act_remain);
    endif;
  endfor;
end;

procedure start_access(r: req_t; offer: offer_t);
var code: 0..BANKS_PER_REQ*2*2-1;
begin
  code := offer - 1;
  gen[r].active := true;
  gen[r].bank := r * BANKS_PER_REQ + code / 4;
  gen[r].hit := (code / 2) % 2 = 1 & bank[gen[r].bank].open;
  gen[r].write := code % 2 = 1;
  if gen[r].cooldown = 0 then gen[r].cooldown := 1; endif;
  entry_gap[r] := 0;
end;

function free_after_dfi(r: req_t): boolean;
begin
  return !gen[r].active
         | exists p: phase_t do
             issue[p].valid & issue[p].req = r & (issue[p].cmd = CMD_RD | issue[p].cmd = CMD_WR)
           endexists;
end;

-- one controller cycle

ruleset offer0: offer_t do
ruleset offer1: offer_t do
  rule "cycle"
    ((offer0 = 0) = !free_after_dfi(0)) & ((offer1 = 0) = !free_after_dfi(1))
  ==>
  begin
    -- check and retire what is on DFI this cycle
    age_history();
    for p: phase_t do
      if issue[p].valid then
        check_dfi(p);
        entry_gap[issue[p].req] := 0;
        if issue[p].cmd = CMD_RD | issue[p].cmd = CMD_WR then
          gen[issue[p].req].active := false;
          undefine gen[issue[p].req].bank;
          undefine gen[issue[p].req].hit;
          undefine gen[issue[p].req].write;
        endif;
        undefine issue[p];
        issue[p].valid := false;
      endif;
    endfor;

    if offer0 != 0 then start_access(0, offer0); endif;
    if offer1 != 0 then start_access(1, offer1); endif;

    -- enter the FIFO, then place
    count_down();
    for r: req_t do
      if gen[r].active & !slot[r].valid & gen[r].cooldown = 0 then
        enter(r);
      endif;
    endfor;
    if slot[0].valid & slot[1].valid & slot[0].fresh & slot[1].fresh then
      if slot[0].enter_phase <= slot[1].enter_phase then tie_first := 0; else tie_first := 1; endif;
    endif;
    arbitrate();

    -- age what is left
    for r: req_t do
      if slot[r].valid then
        assert slot[r].wait < SLOT_BOUND "slot waits past its bound";
        slot[r].wait := slot[r].wait + 1;
        slot[r].fresh := false;
        undefine slot[r].enter_phase;
      endif;
      if gen[r].cooldown > 0 then gen[r].cooldown := gen[r].cooldown - 1; endif;
      entry_gap[r] := 1;
    endfor;
    if !(slot[0].valid & slot[1].valid) then
      undefine tie_first;
    elsif slot[0].wait != slot[1].wait then
      undefine tie_first;
    endif;
  end;
endruleset;
endruleset;

startstate
begin
  for r: req_t do
    gen[r].active := false;
    gen[r].cooldown := 0;
    entry_gap[r] := 1;
    slot[r].valid := false;
    for s: req_t do older[r][s] := false; endfor;
  endfor;
  for p: phase_t do issue[p].valid := false; endfor;
  for b: bank_t do
    bank[b].open := false;
    bank[b].act_remain := 0;
    history[b].act_age := ACT_CAP;
    history[b].pre_age := PRE_CAP;
    history[b].rd_age := RD_CAP;
    history[b].wr_age := WR_CAP;
  endfor;
  act_any_remain := 0;
  cas_any_remain := 0;
  rd_to_wr_remain := 0;
  wr_to_rd_any_remain := 0;
  for g: group_t do
    act_group_remain[g] := 0;
    cas_group_remain[g] := 0;
    wr_to_rd_group_remain[g] := 0;
  endfor;
  for i: 0..FAW_ACTS-1 do
    faw_remain[i] := 0;
    act_history[i] := FAW_CAP;
  endfor;
end;

invariant "at most one ACT, one RD or WR and one PRE per cycle"
  forall p: phase_t do forall q: phase_t do
    (p < q & issue[p].valid & issue[q].valid) -> kind_of(issue[p].cmd) != kind_of(issue[q].cmd)
  endforall endforall;
