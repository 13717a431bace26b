-- Global FIFO and refresh drain messages

const
  NUM_REQ: 2;
  BANKS_PER_REQ: 2;
  NUM_BANK: 4;
  NUM_GROUP: 2;

  -- own-bank waits in cycles, DFI to DFI
  T_RAS: 3;
  T_RTP: 2;
  T_WREC: 3;
  T_RP: 3;
  T_RFC: 3;

  -- rank gaps in cycles, DFI to DFI
  T_RRD_L: 2;
  T_CCD_L: 2;
  T_RTW: 3;
  T_WTR_S: 3;
  T_WTR_L: 4;

  -- A decision reaches DFI two cycles later at the earliest, so waits up to
  -- this value cost nothing at entry.
  ENTRY_LEAD: 2;

  DRAIN_BOUND: 11;
  ACCESS_BOUND: 33;

type
  req_t: 0..NUM_REQ-1;
  req_or_none_t: 0..NUM_REQ;
  bank_t: 0..NUM_BANK-1;
  group_t: 0..NUM_GROUP-1;
  wait_t: 0..T_RFC;
  cas_age_t: 0..T_WTR_L-1;
  held_age_t: 0..2;
  drain_age_t: 0..DRAIN_BOUND;
  access_age_t: 0..ACCESS_BOUND;
  cmd_t: enum { CMD_PRE, CMD_ACT, CMD_RD, CMD_WR };
  maint_t: enum { MAINT_NONE, MAINT_PREA, MAINT_REF };
  refresh_state_t: enum { REF_IDLE, REF_DRAIN, REF_PREA, REF_RFC };

  -- none, or local bank, row hit and direction
  offer_t: 0..BANKS_PER_REQ*2*2;

  gen_t: record
    active: boolean;
    bank: bank_t;
    hit: boolean;
    write: boolean;
    fresh: boolean;
    before_due: boolean;
    sent: boolean;
    sent_cmd: cmd_t;
  end;

  slot_t: record
    valid: boolean;
    cmd: cmd_t;
    bank: bank_t;
  end;

  bank_timer_t: record
    open: boolean;
    wait: wait_t;
  end;

var
  gen: array [req_t] of gen_t;
  slot: array [req_t] of slot_t;
  older: array [req_t] of array [req_t] of boolean;
  issue: array [req_t] of slot_t;
  maint: maint_t;
  bank: array [bank_t] of bank_timer_t;

  -- rank tracker
  act_recent: boolean;
  act_bank: bank_t;
  cas_age: cas_age_t;
  cas_group: group_t;
  cas_write: boolean;

  -- refresh engine
  refresh: refresh_state_t;
  refresh_wait: wait_t;
  refresh_held: boolean;
  held_age: held_age_t;
  drain_age: drain_age_t;
  drain_busy_q: boolean;

  -- observers of DFI and of the FIFO entries
  dram_open: array [bank_t] of boolean;
  dram_hit: array [req_t] of boolean;
  dram_rfc: wait_t;
  hold_on_dfi: boolean;
  entered_first: req_t;
  watch_on: boolean;
  watch_req: req_t;
  watch_age: access_age_t;
  watch_refreshed: boolean;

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

function is_cas(c: cmd_t): boolean;
begin
  return c = CMD_RD | c = CMD_WR;
end;

function same_kind(a: cmd_t; b: cmd_t): boolean;
begin
  return a = b | (is_cas(a) & is_cas(b));
end;

function row_hit(r: req_t): boolean;
begin
  return bank[gen[r].bank].open & gen[r].hit;
end;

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

-- own-bank constraints at the earliest DFI cycle of a new entry
function bank_allows(r: req_t; c: cmd_t): boolean;
begin
  if is_cas(c) then
    return !(act_recent & act_bank = gen[r].bank);
  else
    return bank[gen[r].bank].wait <= ENTRY_LEAD;
  endif;
end;

-- rank constraints for a placement now, on DFI in the next cycle
function rank_allows(c: cmd_t; b: bank_t): boolean;
begin
  if c = CMD_ACT then
    return !(act_recent & group_of(act_bank) = group_of(b));
  elsif !is_cas(c) | cas_age = T_WTR_L - 1 then
    return true;
  elsif cas_write & c = CMD_RD then
    if cas_group = group_of(b) then
      return cas_age + 1 >= T_WTR_L;
    else
      return cas_age + 1 >= T_WTR_S;
    endif;
  elsif !cas_write & c = CMD_WR then
    return cas_age + 1 >= T_RTW;
  elsif cas_group = group_of(b) then
    return cas_age + 1 >= T_CCD_L;
  else
    return true;
  endif;
end;

function drain_busy(r: req_t): boolean;
begin
  return gen[r].active & gen[r].before_due & row_hit(r);
end;

function any_drain_busy(): boolean;
begin
  return exists r: req_t do drain_busy(r) endexists;
end;

function hold_active(): boolean;
begin
  return refresh = REF_DRAIN | refresh = REF_PREA | refresh_held;
end;

function fifo_empty(): boolean;
begin
  return forall r: req_t do !slot[r].valid endforall;
end;

function finishing(r: req_t): boolean;
begin
  return issue[r].valid & is_cas(issue[r].cmd);
end;

function generator_free(r: req_t): boolean;
begin
  return !gen[r].active | finishing(r);
end;

function banks_allow_prea(): boolean;
begin
  return forall b: bank_t do !bank[b].open | bank[b].wait <= 1 endforall;
end;

procedure stop_watch();
begin
  watch_on := false;
  undefine watch_req;
  undefine watch_age;
  undefine watch_refreshed;
end;

-- arbiter

procedure clear_slot(r: req_t);
begin
  slot[r].valid := false;
  undefine slot[r].cmd;
  undefine slot[r].bank;
  for s: req_t do
    older[r][s] := false;
    older[s][r] := false;
  endfor;
  undefine entered_first;
end;

procedure receive_entry(r: req_t; c: cmd_t);
begin
  assert !slot[r].valid "entry into a busy slot";
  slot[r].valid := true;
  slot[r].cmd := c;
  slot[r].bank := gen[r].bank;
  for s: req_t do
    if s != r then
      older[s][r] := slot[s].valid;
      older[r][s] := false;
    endif;
  endfor;

  -- note the entry order apart from the age matrix
  if slot[other(r)].valid then
    entered_first := other(r);
  endif;
end;

procedure receive_withdraw(r: req_t);
begin
  assert slot[r].valid & !is_cas(slot[r].cmd) "withdraw of an empty slot or of a RD or WR";
  clear_slot(r);
end;

procedure place(r: req_t);
begin
  assert slot[r].cmd = CMD_PRE | !slot[other(r)].valid
         | !same_kind(slot[other(r)].cmd, slot[r].cmd) | entered_first = r
    "command passes an older one of its type";
  issue[r] := slot[r];
  clear_slot(r);
end;

function oldest(c: cmd_t): req_or_none_t;
var pick: req_or_none_t;
begin
  pick := NUM_REQ;
  for r: req_t do
    if slot[r].valid & same_kind(slot[r].cmd, c) then
      if pick = NUM_REQ then
        pick := r;
      elsif older[r][pick] then
        pick := r;
      endif;
    endif;
  endfor;
  return pick;
end;

procedure arbitrate();
var act_pick: req_or_none_t;
var cas_pick: req_or_none_t;
var pre_pick: req_or_none_t;
begin
  act_pick := oldest(CMD_ACT);
  cas_pick := oldest(CMD_RD);
  pre_pick := oldest(CMD_PRE);

  -- place each candidate that is legal, at most one of each kind
  if act_pick != NUM_REQ then
    if rank_allows(CMD_ACT, slot[act_pick].bank) then place(act_pick); endif;
  endif;
  if cas_pick != NUM_REQ then
    if rank_allows(slot[cas_pick].cmd, slot[cas_pick].bank) then place(cas_pick); endif;
  endif;
  if pre_pick != NUM_REQ then
    place(pre_pick);
  endif;
end;

-- DFI

procedure retire(r: req_t);
begin
  gen[r].active := false;
  undefine gen[r].bank;
  undefine gen[r].hit;
  undefine gen[r].write;
  gen[r].fresh := false;
  gen[r].before_due := false;
  undefine dram_hit[r];
  if watch_on then
    if watch_req = r then stop_watch(); endif;
  endif;
end;

procedure dfi_command(r: req_t);
var c: cmd_t;
var b: bank_t;
begin
  c := issue[r].cmd;
  b := issue[r].bank;

  -- check the command against the partition, the drain and the DRAM
  assert owner(b) = r "command to a bank outside the partition";
  assert dram_rfc = 0 "command inside tRFC";
  if hold_on_dfi then
    assert is_cas(c) "PRE or ACT on DFI after the due cycle";
    assert gen[r].before_due "RD or WR on DFI of an access that started after the due cycle";
  endif;
  switch c
  case CMD_ACT:
    assert !dram_open[b] "ACT to an open bank";
    dram_open[b] := true;
    dram_hit[r] := true;
  case CMD_PRE:
    assert dram_open[b] "PRE to an idle bank";
    dram_open[b] := false;
    dram_hit[r] := false;
  case CMD_RD, CMD_WR:
    assert gen[r].active & gen[r].bank = b & gen[r].write = (c = CMD_WR)
      "RD or WR that is not the current access";
    assert dram_open[b] & dram_hit[r] "RD or WR to a row that is not open";
  endswitch;

  -- update the bank and rank trackers
  switch c
  case CMD_ACT:
    assert bank[b].wait = 0 "ACT before tRP";
    bank[b].open := true;
    bank[b].wait := T_RAS;
    act_recent := true;
    act_bank := b;
  case CMD_PRE:
    assert bank[b].wait = 0 "PRE before tRAS, tRTP or write recovery";
    bank[b].open := false;
    bank[b].wait := T_RP;
  case CMD_RD, CMD_WR:
    if c = CMD_WR then
      if bank[b].wait < T_WREC then bank[b].wait := T_WREC; endif;
    else
      if bank[b].wait < T_RTP then bank[b].wait := T_RTP; endif;
    endif;
    cas_age := 0;
    cas_group := group_of(b);
    cas_write := c = CMD_WR;
  endswitch;

  -- tell the generator, which moves on after its RD or WR
  assert gen[r].sent & gen[r].sent_cmd = c "issue that the generator did not send";
  gen[r].sent := false;
  undefine gen[r].sent_cmd;
  if c = CMD_ACT then
    gen[r].hit := true;
  elsif is_cas(c) then
    retire(r);
  endif;

  issue[r].valid := false;
  undefine issue[r].cmd;
  undefine issue[r].bank;
end;

procedure dfi_maint();
begin
  switch maint
  case MAINT_PREA:
    assert dram_rfc = 0 "PREA inside tRFC";
    for b: bank_t do
      assert !bank[b].open | bank[b].wait = 0 "PREA before tRAS, tRTP or write recovery";
      dram_open[b] := false;
      bank[b].open := false;
      if bank[b].wait < T_RP then bank[b].wait := T_RP; endif;
    endfor;
    for r: req_t do
      if gen[r].active then
        dram_hit[r] := false;
        gen[r].hit := false;
      endif;
    endfor;
  case MAINT_REF:
    assert dram_rfc = 0 "REF inside tRFC";
    for b: bank_t do
      assert !dram_open[b] & bank[b].wait = 0 "REF to an open bank or before tRP";
      bank[b].wait := T_RFC;
    endfor;
    dram_rfc := T_RFC;

    -- end the hold unless another refresh is held
    hold_on_dfi := refresh_held;
    if !refresh_held then
      for r: req_t do gen[r].before_due := false; endfor;
    endif;
  else
  endswitch;
  maint := MAINT_NONE;
end;

procedure tick();
begin
  for r: req_t do gen[r].fresh := false; endfor;
  for b: bank_t do
    if bank[b].wait > 0 then bank[b].wait := bank[b].wait - 1; endif;
  endfor;
  act_recent := false;
  undefine act_bank;
  if cas_age < T_WTR_L - 1 then
    cas_age := cas_age + 1;
  endif;
  if cas_age = T_WTR_L - 1 then
    undefine cas_group;
    undefine cas_write;
  endif;
  if dram_rfc > 0 then dram_rfc := dram_rfc - 1; endif;
  if refresh = REF_PREA | refresh = REF_RFC then
    if refresh_wait > 0 then refresh_wait := refresh_wait - 1; endif;
  endif;
  if refresh_held then
    if held_age < 2 then held_age := held_age + 1; endif;
  endif;
end;

-- generators

procedure start_access(r: req_t; offer: offer_t);
var code: 0..BANKS_PER_REQ*2*2-1;
var hit: boolean;
begin
  code := offer - 1;
  hit := (code / 2) % 2 = 1;
  assert !gen[r].active & !gen[r].sent "access taken by a busy generator";
  gen[r].active := true;
  gen[r].bank := r * BANKS_PER_REQ + code / 4;
  gen[r].hit := hit & bank[gen[r].bank].open;
  gen[r].write := code % 2 = 1;
  gen[r].fresh := true;
  gen[r].before_due := false;
  dram_hit[r] := hit & dram_open[gen[r].bank];
end;

procedure generate(r: req_t);
var c: cmd_t;
begin
  if gen[r].active & !gen[r].sent then
    c := next_cmd(r);
    if bank_allows(r, c) & (!hold_active() | (is_cas(c) & gen[r].before_due)) then
      receive_entry(r, c);
      gen[r].sent := true;
      gen[r].sent_cmd := c;
    endif;
  endif;
end;

-- refresh engine

procedure refresh_due();
begin
  -- withdraw PRE and ACT before they can reach DFI in the due cycle
  for r: req_t do
    if slot[r].valid & !is_cas(slot[r].cmd) then
      receive_withdraw(r);
      gen[r].sent := false;
      undefine gen[r].sent_cmd;
    endif;
  endfor;

  -- serve it now, or hold it behind the pending one
  if refresh = REF_IDLE then
    refresh := REF_DRAIN;
    drain_age := 0;
    for r: req_t do gen[r].before_due := gen[r].active; endfor;
  else
    refresh_held := true;
    held_age := 0;
  endif;

  -- stop watching an access that meets a second refresh
  if watch_on then
    if watch_refreshed then
      stop_watch();
    else
      watch_refreshed := true;
    endif;
  endif;
end;

procedure refresh_step();
begin
  switch refresh
  case REF_DRAIN:
    if drain_age >= 2 & !drain_busy_q & banks_allow_prea() then
      assert fifo_empty() "FIFO not empty at PREA";
      maint := MAINT_PREA;
      refresh := REF_PREA;
      refresh_wait := T_RP;
      undefine drain_age;
      undefine drain_busy_q;
    else
      assert drain_age < DRAIN_BOUND "drain not finished within its bound";
      drain_age := drain_age + 1;
      drain_busy_q := any_drain_busy();
    endif;
  case REF_PREA:
    if refresh_wait = 0 then
      assert fifo_empty() "FIFO not empty at REF";
      maint := MAINT_REF;
      refresh := REF_RFC;
      refresh_wait := T_RFC;
    endif;
  case REF_RFC:
    if refresh_wait = 0 then
      if refresh_held then
        refresh := REF_DRAIN;
        drain_age := held_age;
        drain_busy_q := any_drain_busy();
        refresh_held := false;
        undefine held_age;
      else
        refresh := REF_IDLE;
        undefine refresh_wait;
      endif;
    endif;
  else
  endswitch;
end;

-- one controller cycle

ruleset offer0: offer_t do
ruleset offer1: offer_t do
ruleset due: boolean do
  rule "cycle"
    (!due | !refresh_held)
    & ((offer0 = 0) = !generator_free(0))
    & ((offer1 = 0) = !generator_free(1))
  ==>
  begin
    tick();

    -- deliver what is on DFI this cycle
    dfi_maint();
    for r: req_t do
      if issue[r].valid then dfi_command(r); endif;
    endfor;

    -- start the next accesses
    if offer0 != 0 then start_access(0, offer0); endif;
    if offer1 != 0 then start_access(1, offer1); endif;

    -- The engine raises the due notice in the cycle before the due cycle,
    -- because a command placed now is on DFI in the due cycle.
    if due then
      refresh_due();
    endif;

    arbitrate();
    for r: req_t do
      generate(r);
    endfor;
    refresh_step();
    if due then
      hold_on_dfi := true;
    endif;

    -- age the watched access
    if watch_on then
      assert watch_age < ACCESS_BOUND "access waits past its bound";
      watch_age := watch_age + 1;
    endif;
  end;
endruleset;
endruleset;
endruleset;

-- watch an access from the cycle it started in
ruleset r: req_t do
  rule "watch"
    gen[r].active & gen[r].fresh & !watch_on & !refresh_held
  ==>
  begin
    watch_on := true;
    watch_req := r;
    watch_age := 1;
    watch_refreshed := refresh != REF_IDLE;
  end;
endruleset;

startstate
begin
  for r: req_t do
    gen[r].active := false;
    gen[r].fresh := false;
    gen[r].before_due := false;
    gen[r].sent := false;
    clear_slot(r);
    issue[r].valid := false;
  endfor;
  maint := MAINT_NONE;
  for b: bank_t do
    bank[b].open := false;
    bank[b].wait := 0;
    dram_open[b] := false;
  endfor;
  act_recent := false;
  cas_age := T_WTR_L - 1;
  refresh := REF_IDLE;
  refresh_held := false;
  dram_rfc := 0;
  hold_on_dfi := false;
  watch_on := false;
end;

invariant "one command per requestor between generator and DFI"
  forall r: req_t do
    !(slot[r].valid & issue[r].valid)
    & ((slot[r].valid | issue[r].valid) = gen[r].sent)
  endforall;

invariant "no PRE or ACT in the FIFO during the hold"
  hold_active() -> forall r: req_t do slot[r].valid -> is_cas(slot[r].cmd) endforall;

invariant "every RD or WR in the FIFO targets its open row"
  forall r: req_t do
    (slot[r].valid & is_cas(slot[r].cmd)) -> (dram_open[slot[r].bank] & dram_hit[r])
  endforall;
