-- ============================================================================
-- pick.m : scheduler two-cycle pick and issue pipeline
-- ============================================================================

-- ============================================================================
-- Sizes, timing in device clocks and rule switches
-- ============================================================================
const
  NUM_BANKS   : 2;
  NUM_GROUPS  : 2;
  NUM_ROWS    : 2;
  QUEUE_DEPTH : 3;
  RD_BURSTS   : 2;

  T_RCD       : 2;
  T_RP        : 2;
  T_RTP       : 5;
  T_WR        : 4;
  T_CCD_S     : 2;
  T_CCD_L     : 4;
  T_RFCPB     : 4;
  TIMER_MAX   : 8;

  AGE_CAP     : 3;
  DRAIN_HOLD  : 4;
  HEAD_BOUND  : 24;
  FORCE_BOUND : 8;

  -- Fixed rules are true. Each false value reproduces one counterexample.
  FORCE_HOLD  : true;
  MASK_ISSUED : true;
  SAME_CYCLE  : true;
  HOLD_WRITES : true;
  AGED_READS  : true;
  PIECE_ENDS  : true;

type
  id_t     : 0..QUEUE_DEPTH-1;
  opt_id_t : 0..QUEUE_DEPTH;
  bank_t   : 0..NUM_BANKS-1;
  group_t  : 0..NUM_GROUPS-1;
  opt_grp_t: 0..NUM_GROUPS;
  row_t    : 0..NUM_ROWS-1;
  burst_t  : 0..RD_BURSTS-1;
  slot_t   : 0..1;
  opt_slot_t : 0..2;
  timer_t  : 0..TIMER_MAX;
  kind_t   : enum { K_RD, K_WR };
  row_op_t : enum { R_ACT, R_PRE };
  cause_t  : enum { D_HIGH, D_COND };

  entry_t : record
    valid : boolean;
    kind  : kind_t;
    bank  : bank_t;
    row   : row_t;
    next  : burst_t;
    rank  : id_t;
    mark  : boolean;
  end;

  bank_state_t : record
    open  : boolean;
    row   : row_t;
    force : boolean;
    t_col : timer_t;
    t_pre : timer_t;
    t_act : timer_t;
  end;

  col_cand_t : record
    id    : opt_id_t;
    burst : burst_t;
  end;

  row_cand_t : record
    id    : opt_id_t;
    op    : row_op_t;
  end;

var
  queue      : array [id_t] of entry_t;
  banks      : array [bank_t] of bank_state_t;
  t_ccd_l    : array [group_t] of timer_t;
  t_ccd_s    : timer_t;
  drain      : boolean;
  cause      : cause_t;
  drain_wait : 0..DRAIN_HOLD;

  -- stage 1 tables and stage 2 masks
  cand_col   : array [group_t] of col_cand_t;
  cand_row   : array [bank_t] of row_cand_t;
  last_id    : opt_id_t;
  last_grp   : opt_grp_t;

  -- checker state
  since_col  : timer_t;
  col_grp    : opt_grp_t;
  head_wait  : 0..HEAD_BOUND+1;
  force_age  : 0..FORCE_BOUND+1;
  refreshed  : array [bank_t] of boolean;

-- ============================================================================
-- Queue helpers
-- ============================================================================
function group_of(b: bank_t): group_t;
begin
  return b % NUM_GROUPS;
end;

function count_valid(): 0..QUEUE_DEPTH;
var n: 0..QUEUE_DEPTH;
begin
  n := 0;
  for i: id_t do
    if queue[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function count_kind(k: kind_t): 0..QUEUE_DEPTH;
var n: 0..QUEUE_DEPTH;
begin
  n := 0;
  for i: id_t do
    if queue[i].valid then
      if queue[i].kind = k then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function is_older(j: id_t; i: id_t): boolean;
begin
  return queue[j].valid & queue[i].valid & queue[j].rank < queue[i].rank;
end;

-- an older entry of kind k to the same bank and row
function older_same_row(i: id_t; k: kind_t): boolean;
begin
  for j: id_t do
    if is_older(j, i) then
      if queue[j].kind = k & queue[j].bank = queue[i].bank
       & queue[j].row = queue[i].row then return true; endif;
    endif;
  endfor;
  return false;
end;

function younger_write_waits(i: id_t): boolean;
begin
  for j: id_t do
    if is_older(i, j) then
      if queue[j].kind = K_WR & queue[j].bank = queue[i].bank
       & queue[j].row = queue[i].row then return true; endif;
    endif;
  endfor;
  return false;
end;

function in_progress(i: id_t): boolean;
begin
  return queue[i].valid & queue[i].kind = K_RD & queue[i].next > 0;
end;

function bank_busy(b: bank_t): boolean;
begin
  for i: id_t do
    if in_progress(i) then
      if queue[i].bank = b then return true; endif;
    endif;
  endfor;
  return false;
end;

function aged(i: id_t): boolean;
begin
  return queue[i].valid & queue[i].rank = 0 & head_wait >= AGE_CAP;
end;

function row_hit(i: id_t): boolean;
begin
  return banks[queue[i].bank].open & banks[queue[i].bank].row = queue[i].row;
end;

-- another queued request hits the row of entry i
function other_hit(i: id_t): boolean;
begin
  for j: id_t do
    if j != i & queue[j].valid then
      if queue[j].bank = queue[i].bank & queue[j].row = queue[i].row then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- a read held back by the drain; only the oldest request can be aged here,
-- and it keeps its bank hold and its open row as in the scheduler
function drain_holds(i: id_t): boolean;
begin
  return drain & drain_wait < DRAIN_HOLD & queue[i].kind = K_RD
       & !younger_write_waits(i) & !in_progress(i);
end;

-- an aged request waits on bank b for another row
function bank_hold(b: bank_t): boolean;
begin
  for i: id_t do
    if aged(i) then
      if (queue[i].kind = K_RD | HOLD_WRITES) & queue[i].bank = b & !row_hit(i) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function read_waits(): boolean;
begin
  for i: id_t do
    if queue[i].valid then
      if queue[i].kind = K_RD & older_same_row(i, K_WR) then return true; endif;
    endif;
  endfor;
  return false;
end;

function better(i: id_t; j: opt_id_t): boolean;
begin
  if j = QUEUE_DEPTH then return true; endif;
  if aged(i) != aged(j) then return aged(i); endif;
  return queue[i].rank < queue[j].rank;
end;

function timer_after(now: timer_t; s: slot_t; t: timer_t): timer_t;
begin
  -- value seen at slot 0 of the next cycle
  if s + t - 2 > now then return s + t - 2; endif;
  return now;
end;

function tick(t: timer_t): timer_t;
begin
  if t >= 2 then return t - 2; endif;
  return 0;
end;

-- ============================================================================
-- Stage 1 eligibility, from queue state at the start of the cycle
-- ============================================================================
function col_eligible(i: id_t): boolean;
var b: bank_t;
begin
  if !queue[i].valid then return false; endif;
  b := queue[i].bank;
  if !row_hit(i) then return false; endif;

  -- a forced or held bank finishes only the piece in progress
  if (FORCE_HOLD & banks[b].force) | bank_hold(b) then
    if !in_progress(i) then return false; endif;
  endif;

  if queue[i].kind = K_RD then
    return !older_same_row(i, K_WR)
         & (!drain | younger_write_waits(i)
            | (AGED_READS & aged(i) & drain_wait = DRAIN_HOLD)
            | (PIECE_ENDS & in_progress(i)));
  else
    return !older_same_row(i, K_RD) & !older_same_row(i, K_WR)
         & (drain | aged(i));
  endif;
end;

-- PRE for a miss waits until no request hits the open row, unless the miss is aged
function pre_eligible(i: id_t): boolean;
var b: bank_t;
begin
  b := queue[i].bank;
  if !banks[b].open | row_hit(i) | bank_busy(b) | banks[b].force then return false; endif;
  if aged(i) then return true; endif;
  for j: id_t do
    if queue[j].valid then
      if row_hit(j) & queue[j].bank = b & (!drain_holds(j) | queue[j].rank = 0) then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- ============================================================================
-- Drain control
-- ============================================================================
function drain_cond(): boolean;
begin
  return (count_kind(K_RD) = 0 & count_kind(K_WR) > 0) | read_waits();
end;

procedure update_drain();
begin
  if !drain then
    if count_kind(K_WR) >= 2 then
      drain := true;
      cause := D_HIGH;
    elsif drain_cond() then
      drain := true;
      cause := D_COND;
    endif;
  endif;
  if drain then
    if cause = D_HIGH then
      if count_kind(K_WR) <= 1 then drain := false; endif;
    else
      if !drain_cond() then drain := false; endif;
    endif;
  endif;
  if !drain then undefine cause; endif;
end;

-- ============================================================================
-- One engine cycle
-- ============================================================================
procedure cycle(arrive: boolean; a_kind: kind_t; a_bank: bank_t; a_row: row_t;
                force_req: boolean; force_bank: bank_t);
var
  new_col   : array [group_t] of col_cand_t;
  new_row   : array [bank_t] of row_cand_t;
  taken     : array [slot_t] of boolean;
  col_pick  : opt_id_t;
  col_burst : burst_t;
  col_slot  : opt_slot_t;
  row_pick  : opt_id_t;
  row_op    : row_op_t;
  row_slot  : opt_slot_t;
  ref_bank  : bank_t;
  ref_slot  : opt_slot_t;
  ref_pre   : boolean;
  b         : bank_t;
  g         : group_t;
  need      : timer_t;
  dist      : 0..TIMER_MAX+1;
  ap        : boolean;
  head      : opt_id_t;
  head_go   : boolean;
  free      : opt_id_t;
begin
  -- stage 1 for the next cycle, from state before this cycle's issue
  for gg: group_t do
    new_col[gg].id := QUEUE_DEPTH;
    for i: id_t do
      if col_eligible(i) then
        if group_of(queue[i].bank) = gg & better(i, new_col[gg].id) then
          new_col[gg].id := i;
        endif;
      endif;
    endfor;
    if new_col[gg].id != QUEUE_DEPTH then
      new_col[gg].burst := queue[new_col[gg].id].next;
    endif;
  endfor;
  for bb: bank_t do
    new_row[bb].id := QUEUE_DEPTH;
    for i: id_t do
      if queue[i].valid then
        if queue[i].bank = bb then
          if !banks[bb].open & !banks[bb].force then
            if better(i, new_row[bb].id) then
              new_row[bb].id := i;
              new_row[bb].op := R_ACT;
            endif;
          elsif pre_eligible(i) then
            if better(i, new_row[bb].id) then
              new_row[bb].id := i;
              new_row[bb].op := R_PRE;
            endif;
          endif;
        endif;
      endif;
    endfor;
  endfor;

  taken[0] := false;
  taken[1] := false;

  -- forced refresh first: PRE once the piece ends, then REFPB
  ref_slot := 2;
  ref_pre := false;
  for bb: bank_t do
    if banks[bb].force then
      ref_bank := bb;
      if banks[bb].open then
        if !bank_busy(bb) & banks[bb].t_pre <= 1 then
          ref_slot := banks[bb].t_pre;
          ref_pre := true;
        endif;
      else
        if banks[bb].t_act <= 1 then ref_slot := banks[bb].t_act; endif;
      endif;
    endif;
  endfor;
  if ref_slot != 2 then taken[ref_slot] := true; endif;

  -- stage 2 column pick with registered ready bits and masks
  -- The arbiter withholds a column command from the bank that the forced
  -- refresh uses in this cycle, because stage 1 ran before the force.
  col_pick := QUEUE_DEPTH;
  for gg: group_t do
    if cand_col[gg].id != QUEUE_DEPTH then
      if queue[cand_col[gg].id].valid
       & (!MASK_ISSUED | (cand_col[gg].id != last_id & gg != last_grp)) then
        b := queue[cand_col[gg].id].bank;
        need := banks[b].t_col;
        if t_ccd_l[gg] > need then need := t_ccd_l[gg]; endif;
        if t_ccd_s > need then need := t_ccd_s; endif;
        if SAME_CYCLE & ref_slot != 2 then
          if ref_bank = b then need := TIMER_MAX; endif;
        endif;
        if banks[b].open & need <= 1 then
          if better(cand_col[gg].id, col_pick) then
            col_pick := cand_col[gg].id;
            col_burst := cand_col[gg].burst;
          endif;
        endif;
      endif;
    endif;
  endfor;
  col_slot := 2;
  if col_pick != QUEUE_DEPTH then
    b := queue[col_pick].bank;
    need := banks[b].t_col;
    if t_ccd_l[group_of(b)] > need then need := t_ccd_l[group_of(b)]; endif;
    if t_ccd_s > need then need := t_ccd_s; endif;
    if need = 0 & !taken[0] then
      col_slot := 0;
    elsif !taken[1] then
      col_slot := 1;
    endif;
    if col_slot = 2 then
      col_pick := QUEUE_DEPTH;
    else
      taken[col_slot] := true;
    endif;
  endif;

  -- stage 2 row pick, oldest ready candidate
  row_pick := QUEUE_DEPTH;
  for bb: bank_t do
    if cand_row[bb].id != QUEUE_DEPTH then
      if queue[cand_row[bb].id].valid then
        if cand_row[bb].op = R_ACT then
          if !banks[bb].open & !banks[bb].force & banks[bb].t_act <= 1 then
            if better(cand_row[bb].id, row_pick) then
              row_pick := cand_row[bb].id;
              row_op := R_ACT;
            endif;
          endif;
        else
          if banks[bb].open & !bank_busy(bb) & banks[bb].t_pre <= 1 then
            if better(cand_row[bb].id, row_pick) then
              row_pick := cand_row[bb].id;
              row_op := R_PRE;
            endif;
          endif;
        endif;
      endif;
    endif;
  endfor;
  row_slot := 2;
  if row_pick != QUEUE_DEPTH then
    b := queue[row_pick].bank;
    if row_op = R_ACT then need := banks[b].t_act; else need := banks[b].t_pre; endif;
    if need = 0 & !taken[0] then
      row_slot := 0;
    elsif !taken[1] then
      row_slot := 1;
    endif;
    if row_slot = 2 then row_pick := QUEUE_DEPTH; endif;
  endif;
  if row_pick = QUEUE_DEPTH then undefine row_op; endif;

  -- a row command never goes to a bank the forced refresh uses this cycle
  if row_pick != QUEUE_DEPTH & ref_slot != 2 then
    if queue[row_pick].bank = ref_bank then row_pick := QUEUE_DEPTH; endif;
  endif;

  -- timers move to the next cycle before this cycle's commands land
  for bb: bank_t do
    banks[bb].t_col := tick(banks[bb].t_col);
    banks[bb].t_pre := tick(banks[bb].t_pre);
    banks[bb].t_act := tick(banks[bb].t_act);
  endfor;
  for gg: group_t do t_ccd_l[gg] := tick(t_ccd_l[gg]); endfor;
  t_ccd_s := tick(t_ccd_s);

  -- forced refresh command
  if ref_slot != 2 then
    if ref_pre then
      if bank_busy(ref_bank) then error "forced PRE ends a piece in progress"; endif;
      banks[ref_bank].open := false;
      undefine banks[ref_bank].row;
      banks[ref_bank].t_act := timer_after(banks[ref_bank].t_act, ref_slot, T_RP);
    else
      banks[ref_bank].force := false;
      refreshed[ref_bank] := true;
      banks[ref_bank].t_act := timer_after(banks[ref_bank].t_act, ref_slot, T_RFCPB);
    endif;
  endif;

  -- column command and its checks
  head := QUEUE_DEPTH;
  for i: id_t do
    if queue[i].valid then
      if queue[i].rank = 0 then head := i; endif;
    endif;
  endfor;
  head_go := false;

  if col_pick != QUEUE_DEPTH then
    b := queue[col_pick].bank;
    g := group_of(b);
    if !banks[b].open then error "column command to a closed bank"; endif;
    if banks[b].row != queue[col_pick].row then error "column command to another row"; endif;
    if col_burst != queue[col_pick].next then error "burst out of order"; endif;
    dist := since_col + col_slot;
    if dist < T_CCD_S then error "tCCD_S broken"; endif;
    if col_grp = g & dist < T_CCD_L then error "tCCD_L broken"; endif;
    if queue[col_pick].kind = K_RD then
      if older_same_row(col_pick, K_WR) then error "read passes an older write to its row"; endif;
    else
      if older_same_row(col_pick, K_RD) then error "write passes an older read of its row"; endif;
    endif;

    t_ccd_l[g] := timer_after(t_ccd_l[g], col_slot, T_CCD_L);
    t_ccd_s := timer_after(t_ccd_s, col_slot, T_CCD_S);
    if col_pick = head then head_go := true; endif;

    ap := false;
    if queue[col_pick].kind = K_RD then
      banks[b].t_pre := timer_after(banks[b].t_pre, col_slot, T_RTP);
      if queue[col_pick].next = RD_BURSTS - 1 then
        ap := !other_hit(col_pick);
      endif;
    else
      banks[b].t_pre := timer_after(banks[b].t_pre, col_slot, T_WR);
      ap := !other_hit(col_pick);
    endif;

    if ap then
      banks[b].open := false;
      undefine banks[b].row;
      banks[b].t_act := timer_after(banks[b].t_act, col_slot, T_RTP + T_RP);
    endif;

    if queue[col_pick].kind = K_RD & queue[col_pick].next < RD_BURSTS - 1 then
      queue[col_pick].next := queue[col_pick].next + 1;
    else
      for i: id_t do
        if is_older(col_pick, i) then queue[i].rank := queue[i].rank - 1; endif;
      endfor;
      undefine queue[col_pick];
      queue[col_pick].valid := false;
    endif;

    since_col := 2 - col_slot;
    col_grp := g;
    last_id := col_pick;
    last_grp := g;
  else
    if since_col + 2 > T_CCD_L then since_col := T_CCD_L; else since_col := since_col + 2; endif;
    last_id := QUEUE_DEPTH;
    last_grp := NUM_GROUPS;
  endif;

  -- row command and its checks
  if row_pick != QUEUE_DEPTH then
    b := queue[row_pick].bank;
    if row_op = R_ACT then
      if banks[b].open then error "ACT to an open bank"; endif;
      if banks[b].force then error "ACT to a blocked bank"; endif;
      banks[b].open := true;
      banks[b].row := queue[row_pick].row;
      banks[b].t_col := timer_after(banks[b].t_col, row_slot, T_RCD);
    else
      if !banks[b].open then error "PRE to a closed bank"; endif;
      if bank_busy(b) then error "PRE ends a piece in progress"; endif;
      banks[b].open := false;
      undefine banks[b].row;
      banks[b].t_act := timer_after(banks[b].t_act, row_slot, T_RP);
    endif;
  endif;

  -- progress of the oldest request
  if head = QUEUE_DEPTH | head_go | !queue[head].valid then
    head_wait := 0;
  elsif queue[head].rank != 0 then
    head_wait := 0;
  elsif head_wait <= HEAD_BOUND then
    head_wait := head_wait + 1;
  endif;

  -- arrival into the lowest free entry
  if arrive then
    free := QUEUE_DEPTH;
    for i: id_t do
      if !queue[i].valid & free = QUEUE_DEPTH then free := i; endif;
    endfor;
    if free != QUEUE_DEPTH then
      queue[free].rank := count_valid();
      queue[free].valid := true;
      queue[free].kind := a_kind;
      queue[free].bank := a_bank;
      queue[free].row := a_row;
      queue[free].next := 0;
      queue[free].mark := false;
    endif;
  endif;

  -- A bank is forced at most once per tREFI, far longer than any bound here,
  -- so a bank refreshed during the oldest request's wait is not forced again.
  if head_wait = 0 then
    for bb: bank_t do refreshed[bb] := false; endfor;
  endif;
  if force_req then
    if !banks[0].force & !banks[1].force & !refreshed[force_bank] then
      banks[force_bank].force := true;
    endif;
  endif;
  -- cycles a forced bank stays open
  if exists bb: bank_t do banks[bb].force & banks[bb].open endexists then
    if force_age <= FORCE_BOUND then force_age := force_age + 1; endif;
  else
    force_age := 0;
  endif;

  -- drain hold: drain cycles with an aged read queued. At expiry the aged
  -- reads are marked, and the count restarts once every marked read issued.
  if drain_wait = DRAIN_HOLD then
    if !exists i: id_t do queue[i].valid & queue[i].mark endexists then
      drain_wait := 0;
    endif;
  elsif !exists i: id_t do aged(i) & queue[i].kind = K_RD endexists then
    drain_wait := 0;
  elsif drain then
    drain_wait := drain_wait + 1;
    if drain_wait = DRAIN_HOLD then
      for i: id_t do
        if queue[i].valid then
          queue[i].mark := aged(i) & queue[i].kind = K_RD;
        endif;
      endfor;
    endif;
  endif;

  update_drain();

  -- idle checker and hold state
  if since_col >= T_CCD_L then col_grp := NUM_GROUPS; endif;
  if drain_wait != DRAIN_HOLD then
    for i: id_t do
      if queue[i].valid then queue[i].mark := false; endif;
    endfor;
  endif;

  for gg: group_t do
    cand_col[gg] := new_col[gg];
    if cand_col[gg].id = QUEUE_DEPTH then undefine cand_col[gg].burst; endif;
  endfor;
  for bb: bank_t do
    cand_row[bb] := new_row[bb];
    if cand_row[bb].id = QUEUE_DEPTH then undefine cand_row[bb].op; endif;
  endfor;
end;

-- ============================================================================
-- Environment: one rule is one engine cycle
-- ============================================================================
-- Bank 0 takes reads of both rows and writes to row 1, bank 1 reads of one
-- row, which is enough for row conflicts in one bank group and spacing
-- across two. Writes to row 0 as well took the model past five minutes.
ruleset a: 0..3 do
  rule "cycle with arrival"
    true
  ==>
    if a < 2 then
      cycle(true, K_RD, 0, a, false, 0);
    elsif a = 2 then
      cycle(true, K_WR, 0, 1, false, 0);
    else
      cycle(true, K_RD, 1, 0, false, 0);
    endif;
  endrule;
endruleset;

-- Only bank 0 is forced, because every row conflict is in bank 0.
rule "cycle with force"
  true
==>
  cycle(false, K_RD, 0, 0, true, 0);
endrule;

rule "idle cycle"
  true
==>
  cycle(false, K_RD, 0, 0, false, 0);
endrule;

-- ============================================================================
-- Reset state
-- ============================================================================
startstate "reset"
begin
  for i: id_t do
    undefine queue[i];
    queue[i].valid := false;
  endfor;
  for bb: bank_t do
    banks[bb].open := false;
    banks[bb].force := false;
    refreshed[bb] := false;
    banks[bb].t_col := 0;
    banks[bb].t_pre := 0;
    banks[bb].t_act := 0;
    cand_row[bb].id := QUEUE_DEPTH;
  endfor;
  for gg: group_t do
    t_ccd_l[gg] := 0;
    cand_col[gg].id := QUEUE_DEPTH;
  endfor;
  t_ccd_s := 0;
  drain := false;
  drain_wait := 0;
  last_id := QUEUE_DEPTH;
  last_grp := NUM_GROUPS;
  since_col := T_CCD_L;
  col_grp := NUM_GROUPS;
  head_wait := 0;
  force_age := 0;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "oldest request issues within the bound"
  head_wait <= HEAD_BOUND;

invariant "forced bank precharged within the bound"
  force_age <= FORCE_BOUND;
