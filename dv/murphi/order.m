-- ============================================================================
-- order.m : read, write and fence ordering on one channel
-- ============================================================================

-- ============================================================================
-- Sizes and rule switches
-- ============================================================================
const
  NUM_ROWS        : 2;
  NUM_COLS        : 2;
  RQ_DEPTH        : 2;
  WQ_DEPTH        : 2;
  LIST_DEPTH      : 4;
  HIGH_MARK       : 2;
  LOW_MARK        : 1;

  -- Fixed rules are true. Each false value reproduces one counterexample.
  FENCE_AT_WINDOW : true;
  WRITE_WAITS_RD  : true;
  DRAIN_HOLDS     : true;
  WRITE_AGE_CAP   : true;

type
  row_t    : 0..NUM_ROWS-1;
  col_t    : 0..NUM_COLS-1;
  burst_t  : 0..NUM_COLS;
  kind_t   : enum { K_RD, K_WR };
  cause_t  : enum { D_HIGH, D_COND };
  job_t    : enum { J_IDLE, J_FENCE, J_PUSH, J_WAIT };

  -- queue entry in acceptance order
  entry_t : record
    kind   : kind_t;
    row    : row_t;
    col    : col_t;
    issued : burst_t;
    fenced : boolean;
  end;


var
  -- window, one burst taken from the host and not yet pushed
  win_full : boolean;
  win_row  : row_t;
  win_col  : col_t;
  win_early: boolean;
  bresp    : 0..1;

  -- credits
  wq_cred  : 0..WQ_DEPTH;
  rq_cred  : 0..RQ_DEPTH;

  -- fenced job
  job      : job_t;
  job_row  : row_t;
  owed     : 0..WQ_DEPTH+1;

  -- channel
  list     : array [0..LIST_DEPTH-1] of entry_t;
  list_n   : 0..LIST_DEPTH;
  drain    : boolean;
  cause    : cause_t;

  -- PHY and device
  wdata    : boolean;
  dev_wait : boolean;
  dev_row  : row_t;
  dev_col  : col_t;

-- ============================================================================
-- Queue helpers
-- ============================================================================
function count_kind(k: kind_t): 0..LIST_DEPTH;
var n: 0..LIST_DEPTH;
begin
  n := 0;
  for i := 0 to LIST_DEPTH-1 do
    if i < list_n then
      if list[i].kind = k then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- an older entry of kind k to the same row
function older(i: 0..LIST_DEPTH-1; k: kind_t): boolean;
begin
  for j := 0 to LIST_DEPTH-1 do
    if j < i then
      if list[j].kind = k & list[j].row = list[i].row then return true; endif;
    endif;
  endfor;
  return false;
end;

-- a younger write waits on read i
function write_waits_on(i: 0..LIST_DEPTH-1): boolean;
begin
  for j := 0 to LIST_DEPTH-1 do
    if j > i & j < list_n then
      if list[j].kind = K_WR & list[j].row = list[i].row then return true; endif;
    endif;
  endfor;
  return false;
end;

function read_waits(): boolean;
begin
  for i := 0 to LIST_DEPTH-1 do
    if i < list_n then
      if list[i].kind = K_RD & older(i, K_WR) then return true; endif;
    endif;
  endfor;
  return false;
end;

-- an older write to the burst that read i issues next
function older_burst(i: 0..LIST_DEPTH-1): boolean;
begin
  for j := 0 to LIST_DEPTH-1 do
    if j < i then
      if list[j].kind = K_WR & list[j].row = list[i].row
       & list[j].col = list[i].issued then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure remove(i: 0..LIST_DEPTH-1);
begin
  for j := 0 to LIST_DEPTH-2 do
    if j >= i & j + 1 < list_n then list[j] := list[j+1]; endif;
  endfor;
  undefine list[list_n-1];
  list_n := list_n - 1;
end;

-- ============================================================================
-- Drain control, evaluated after every step as the scheduler does each cycle
-- ============================================================================
function drain_cond(): boolean;
begin
  return (count_kind(K_RD) = 0 & count_kind(K_WR) > 0)
       | read_waits()
       | job = J_FENCE;
end;

procedure update_drain();
begin
  if !drain then
    if count_kind(K_WR) >= HIGH_MARK then
      drain := true;
      cause := D_HIGH;
    elsif drain_cond() then
      drain := true;
      cause := D_COND;
    endif;
  endif;

  if drain then
    if cause = D_HIGH | !DRAIN_HOLDS then
      if count_kind(K_WR) <= LOW_MARK then drain := false; endif;
    else
      if !drain_cond() then drain := false; endif;
    endif;
  endif;

  if !drain then undefine cause; endif;
end;

procedure accept_write();
begin
  if count_kind(K_WR) = WQ_DEPTH then error "write push without credit"; endif;
  list[list_n].kind   := K_WR;
  list[list_n].row    := win_row;
  list[list_n].col    := win_col;
  list[list_n].fenced := false;
  list_n := list_n + 1;
  win_full := false;
  undefine win_row;
  undefine win_col;
  undefine win_early;
  if bresp = 0 then error "write response without a write"; endif;
  bresp := 0;
  update_drain();
end;

procedure accept_read(r: row_t; fenced: boolean);
begin
  if count_kind(K_RD) = RQ_DEPTH then error "read push without credit"; endif;

  -- a fenced read must follow every window burst taken before dispatch
  if fenced & win_full then
    if win_early then error "fenced read ahead of an earlier window write"; endif;
  endif;

  list[list_n].kind   := K_RD;
  list[list_n].row    := r;
  list[list_n].issued := 0;
  list[list_n].fenced := fenced;
  list_n := list_n + 1;
  update_drain();
end;

-- ============================================================================
-- Host and window
-- ============================================================================
ruleset r: row_t; c: col_t do
  rule "host window write"
    !win_full
  ==>
    win_full  := true;
    win_row   := r;
    win_col   := c;
    win_early := false;
    bresp := 1;
  endrule;
endruleset;

-- the push is the channel's acceptance
rule "window push"
  win_full & wq_cred > 0 & list_n < LIST_DEPTH
==>
  wq_cred := wq_cred - 1;
  accept_write();
endrule;

-- ============================================================================
-- Gather path and fenced job
-- ============================================================================
ruleset r: row_t do
  rule "gather read"
    rq_cred > 0 & list_n < LIST_DEPTH
  ==>
    rq_cred := rq_cred - 1;
    accept_read(r, false);
  endrule;

  -- the fence counts what the window has taken, or only what it has pushed
  rule "fenced job dispatch"
    job = J_IDLE
  ==>
    job := J_FENCE;
    job_row := r;
    owed := count_kind(K_WR);
    if win_full then
      win_early := true;
      if FENCE_AT_WINDOW then owed := owed + 1; endif;
    endif;
    update_drain();
  endrule;
endruleset;

rule "fence lifts"
  job = J_FENCE & owed = 0
==>
  job := J_PUSH;
  update_drain();
endrule;

rule "fenced read push"
  job = J_PUSH & rq_cred > 0 & list_n < LIST_DEPTH
==>
  rq_cred := rq_cred - 1;
  job := J_WAIT;
  accept_read(job_row, true);
endrule;

-- ============================================================================
-- Channel issue
-- ============================================================================
ruleset i: 0..LIST_DEPTH-1 do
  -- a read never follows write data still on its way
  rule "issue read burst"
    i < list_n & !wdata
  & list[i].kind = K_RD
  & !older(i, K_WR)
  & (!drain | write_waits_on(i))
  ==>
    if dev_wait then error "read command while write data is owed"; endif;
    if older_burst(i) then
      error "read returns data older than an accepted write";
    endif;
    if list[i].issued = NUM_COLS - 1 then
      if list[i].fenced then
        job := J_IDLE;
        undefine job_row;
      endif;
      remove(i);
      rq_cred := rq_cred + 1;
    else
      list[i].issued := list[i].issued + 1;
    endif;
    update_drain();
  endrule;

  -- outside a drain only the oldest entry can reach the age cap
  rule "issue write"
    i < list_n & !wdata
  & list[i].kind = K_WR
  & !older(i, K_WR)
  & (!WRITE_WAITS_RD | !older(i, K_RD))
  & (drain | (WRITE_AGE_CAP & i = 0))
  ==>
    if dev_wait then error "write command while write data is owed"; endif;
    for j := 0 to LIST_DEPTH-1 do
      if j < i then
        if list[j].kind = K_RD & list[j].row = list[i].row then
          if list[j].issued > 0 then
            error "write splits an older read piece";
          else
            error "read would return data newer than its acceptance";
          endif;
        endif;
      endif;
    endfor;
    dev_wait := true;
    dev_row := list[i].row;
    dev_col := list[i].col;
    wdata := true;
    remove(i);
    wq_cred := wq_cred + 1;
    if owed > 0 then owed := owed - 1; endif;
    update_drain();
  endrule;
endruleset;

-- ============================================================================
-- Device
-- ============================================================================
rule "device takes write data"
  wdata
==>
  if !dev_wait then error "write data without a write command"; endif;
  dev_wait := false;
  undefine dev_row;
  undefine dev_col;
  wdata := false;
endrule;

-- ============================================================================
-- Reset state
-- ============================================================================
startstate "reset"
begin
  win_full := false;
  bresp := 0;
  wq_cred := WQ_DEPTH;
  rq_cred := RQ_DEPTH;
  job := J_IDLE;
  owed := 0;
  list_n := 0;
  drain := false;
  wdata := false;
  dev_wait := false;
end;

-- ============================================================================
-- Properties
-- ============================================================================
invariant "credits balance"
  wq_cred + count_kind(K_WR) = WQ_DEPTH
& rq_cred + count_kind(K_RD) = RQ_DEPTH;

-- from every state the channel can empty and the fenced job finish
liveness "channel empties"
  list_n = 0 & !wdata & job = J_IDLE & !win_full;
