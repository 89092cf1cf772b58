const
  READ_DEPTH: 2;
  WRITE_DEPTH: 2;
  LINE_COUNT: 2;
  ENTRY_COUNT: READ_DEPTH + WRITE_DEPTH;
  HIGH_WATERMARK: 2;
  LOW_WATERMARK: 0;
  MIN_BATCH: 2;
  ROW_CYCLE: 2;
  PROGRESS_BOUND: 17;
  -- count the cycles that the oldest urgent entry waits
  PROGRESS_CHECK: true;
  -- prove that the queues can drain from every state
  DRAIN_CHECK: true;
  -- let the page policy close an idle row in any cycle
  PAGE_POLICY: true;
  -- pieces to the second row (arrivals 7 and 8)
  SECOND_ROW: true;
  -- partial pieces (arrivals 1, 3 and 4)
  PARTIAL_PIECES: true;
  -- writes of value 1 to address 0 (arrivals 4 and 6)
  SECOND_VALUE: true;
  -- let the timing engine hold back an ACT or PRE in any cycle
  ROW_TIMING_FREE: true;

  -- a chained write also waits for every queued read to its address
  CHAIN_LOADS_WAR: true;
  -- a pin also clears the write from the ready vector of the next pick
  PIN_MASKS_NEXT_PICK: true;
  -- the minimum batch of a mode started by the oldest urgent entry holds
  -- only for urgent entries that need no PRE
  BATCH_WITHOUT_PRE: true;
  -- insertion stage 1 blocks the write that its piece may pin or merge into
  STAGE1_BLOCK: false;

type
  -- one bank, and each address is a row of it
  address_t: 0..1;
  byte_t: 0..1;
  value_t: 0..1;
  mask_t: array[byte_t] of boolean;
  bytes_t: array[byte_t] of value_t;
  memory_t: array[address_t] of bytes_t;
  read_index_t: scalarset(READ_DEPTH);
  write_index_t: scalarset(WRITE_DEPTH);
  age_t: 0..ENTRY_COUNT - 1;
  count_t: 0..ENTRY_COUNT;
  forward_slot_t: 0..LINE_COUNT - 1;
  arrival_t: 0..8;

  command_t: enum { NO_COMMAND, READ_COMMAND, WRITE_COMMAND };
  row_command_t: enum { NO_ROW_COMMAND, ACTIVATE, PRECHARGE };
  mode_t: enum { READ_MODE, WRITE_MODE };
  outcome_t: enum { NO_PIECE, READ_ENTRY, FORWARDED, WRITE_ENTRY, MERGED };

  read_entry_t: record
    valid: boolean;
    address: address_t;
    held: boolean;
    hold_on: write_index_t;
    expect: bytes_t;
    age: age_t;
  end;

  write_entry_t: record
    valid: boolean;
    issued: boolean;
    address: address_t;
    mask: mask_t;
    data: bytes_t;
    latest: boolean;
    war: array[read_index_t] of boolean;
    chained: boolean;
    predecessor: write_index_t;
    age: age_t;
  end;

  -- piece in the insertion pipeline, with the stage 1 compare results
  piece_t: record
    valid: boolean;
    is_write: boolean;
    address: address_t;
    mask: mask_t;
    data: bytes_t;
    has_latest: boolean;
    latest: write_index_t;
    reads: array[read_index_t] of boolean;
  end;

  forward_t: record
    valid: boolean;
    source: write_index_t;
    expect: bytes_t;
  end;

  pick_t: record
    command: command_t;
    read: read_index_t;
    write: write_index_t;
  end;

  bank_t: record
    open: boolean;
    row: address_t;
    kept: boolean;
    kept_for: mode_t;
  end;

var
  read_queue: array[read_index_t] of read_entry_t;
  write_queue: array[write_index_t] of write_entry_t;
  stage1: piece_t;
  stage2: piece_t;
  previous_outcome: outcome_t;
  previous_read: read_index_t;
  previous_write: write_index_t;
  forwards: array[forward_slot_t] of forward_t;
  ready_read: array[read_index_t] of boolean;
  ready_write: array[write_index_t] of boolean;
  last_pick: pick_t;
  blocked: boolean;
  blocked_write: write_index_t;
  last_precharge: boolean;
  bank: bank_t;
  unused_act: boolean;
  mode: mode_t;
  mode_cas: 0..MIN_BATCH;
  mode_cycles: 0..ROW_CYCLE;
  mode_urgent: boolean;
  aged: count_t;
  waiting: 0..PROGRESS_BOUND;
  device: memory_t;
  reference: memory_t;

-- helpers

function entry_count(): count_t;
var count: count_t;
begin
  count := 0;
  for r: read_index_t do
    if read_queue[r].valid then count := count + 1; endif;
  end;
  for w: write_index_t do
    if write_queue[w].valid then count := count + 1; endif;
  end;
  return count;
end;

function pins(w: write_index_t): count_t;
var count: count_t;
begin
  count := 0;
  for f: forward_slot_t do
    if forwards[f].valid & forwards[f].source = w then count := count + 1; endif;
  end;
  return count;
end;

function held_on(w: write_index_t): boolean;
begin
  return exists r: read_index_t do
    read_queue[r].valid & read_queue[r].held & read_queue[r].hold_on = w
  end;
end;

-- an aged or held-on write takes no new pin or merge
function sealed(w: write_index_t): boolean;
begin
  return write_queue[w].age < aged | held_on(w);
end;

function read_eligible(r: read_index_t): boolean;
begin
  return read_queue[r].valid & !read_queue[r].held;
end;

function write_eligible(w: write_index_t): boolean;
begin
  return write_queue[w].valid
       & !write_queue[w].issued
       & !write_queue[w].chained
       & pins(w) = 0
       & forall r: read_index_t do !write_queue[w].war[r] end;
end;

function hits(address: address_t): boolean;
begin
  return bank.open & bank.row = address;
end;

-- the bank holds a row kept for the other queue's CAS, and not this entry's row
function kept_from(queue: mode_t; address: address_t): boolean;
begin
  return bank.open & bank.kept & bank.kept_for != queue & bank.row != address;
end;

function is_full(mask: mask_t): boolean;
begin
  return forall b: byte_t do mask[b] end;
end;

function covers(have: mask_t; need: mask_t): boolean;
begin
  return forall b: byte_t do need[b] -> have[b] end;
end;

-- ages stay dense, and the aged entries are always the oldest ones
procedure remove_age(age: age_t);
begin
  if age < aged then aged := aged - 1; endif;
  for r: read_index_t do
    if read_queue[r].valid & read_queue[r].age > age then
      read_queue[r].age := read_queue[r].age - 1;
    endif;
  end;
  for w: write_index_t do
    if write_queue[w].valid & write_queue[w].age > age then
      write_queue[w].age := write_queue[w].age - 1;
    endif;
  end;
end;

procedure free_read(r: read_index_t);
var age: age_t;
begin
  age := read_queue[r].age;
  undefine read_queue[r];
  read_queue[r].valid := false;
  remove_age(age);
end;

procedure free_write(w: write_index_t);
var age: age_t;
begin
  age := write_queue[w].age;
  undefine write_queue[w];
  write_queue[w].valid := false;
  remove_age(age);
end;

-- urgency passes from a held read to its write and from a write to its WAR
-- reads and WAW predecessor. Entries reach the age cap in age order and
-- every dependency points at an older entry, so the urgent entries are
-- exactly the aged ones, which an invariant below checks.
function urgent_read(r: read_index_t): boolean;
begin
  return read_queue[r].valid & read_queue[r].age < aged;
end;

function urgent_write(w: write_index_t): boolean;
begin
  return write_queue[w].valid & !write_queue[w].issued & write_queue[w].age < aged;
end;

-- stage 2 candidates: registered ready bits less the previous commands
function read_candidate(r: read_index_t): boolean;
begin
  return ready_read[r]
       & !(last_pick.command = READ_COMMAND & last_pick.read = r)
       & !last_precharge;
end;

function write_candidate(w: write_index_t): boolean;
begin
  return ready_write[w]
       & !(last_pick.command = WRITE_COMMAND & last_pick.write = w)
       & !(blocked & blocked_write = w)
       & !last_precharge;
end;

function read_capacity(): boolean;
var
  entries: 0..READ_DEPTH + 2;
  lines: 0..LINE_COUNT + READ_DEPTH + 2;
begin
  entries := 0;
  for r: read_index_t do
    if read_queue[r].valid then entries := entries + 1; endif;
  end;
  if stage1.valid & !stage1.is_write then entries := entries + 1; endif;
  if stage2.valid & !stage2.is_write then entries := entries + 1; endif;
  lines := entries;
  for f: forward_slot_t do
    if forwards[f].valid then lines := lines + 1; endif;
  end;
  return entries < READ_DEPTH & lines < LINE_COUNT;
end;

function write_capacity(): boolean;
var count: 0..WRITE_DEPTH + 2;
begin
  count := 0;
  for w: write_index_t do
    if write_queue[w].valid then count := count + 1; endif;
  end;
  if stage1.valid & stage1.is_write then count := count + 1; endif;
  if stage2.valid & stage2.is_write then count := count + 1; endif;
  return count < WRITE_DEPTH;
end;

function flushed(a: address_t; b: byte_t): value_t;
var value: value_t;
begin
  value := device[a][b];
  for age: age_t do
    for w: write_index_t do
      if write_queue[w].valid & write_queue[w].address = a & write_queue[w].age = age
         & write_queue[w].mask[b] then
        value := write_queue[w].data[b];
      endif;
    end;
  end;
  return value;
end;

-- one controller cycle
--   arrival: 0 none, 1 read of byte 0, 2 read of both bytes,
--            3 and 4 write of byte 0 with value 0 or 1, 5 and 6 full write,
--            all to address 0; 7 read and 8 full write of value 1 to address 1
--   timing: the timing engine allows a CAS in this cycle
--   row_timing: the timing engine allows an ACT or PRE in this cycle
--   port_free: the forward engine has the buffer ports in this cycle
--   ageing: the next oldest entry reaches the age cap
--   timeout: the page policy would close an idle row in this cycle

ruleset arrival: arrival_t; timing: boolean; row_timing: boolean; port_free: boolean;
        ageing: boolean; timeout: boolean do
rule "cycle"
  (SECOND_ROW | arrival < 7)
  & (PARTIAL_PIECES | (arrival != 1 & arrival != 3 & arrival != 4))
  & (SECOND_VALUE | (arrival != 4 & arrival != 6))
  & (arrival = 0 | ((arrival <= 2 | arrival = 7) & read_capacity())
               | (arrival >= 3 & arrival != 7 & write_capacity()))
  & (port_free | forwards[0].valid)
  & (ROW_TIMING_FREE | row_timing)
  & (!ageing | aged < entry_count())
  & (!timeout | (PAGE_POLICY & row_timing & bank.open & !bank.kept))
==>
var
  has_oldest: boolean;
  oldest_is_write: boolean;
  oldest_read: read_index_t;
  oldest_write: write_index_t;
  oldest_address: address_t;
  oldest_age: age_t;
  oldest_eligible: boolean;
  mode_reads: boolean;
  mode_writes: boolean;
  own_urgent: boolean;
  waiting_writes: count_t;
  queued_writes: boolean;
  may_end: boolean;
  next_mode: mode_t;
  next_ready_read: array[read_index_t] of boolean;
  next_ready_write: array[write_index_t] of boolean;
  row_command: row_command_t;
  row_urgent: boolean;
  row_address: address_t;
  row_for: mode_t;
  has_target: boolean;
  target_address: address_t;
  target_age: age_t;
  pending_hit: boolean;
  idle_row: boolean;
  fast_path: boolean;
  compared: piece_t;
  pick: pick_t;
  best_urgent: boolean;
  best_first: boolean;
  best_age: age_t;
  found: boolean;
  has_latest: boolean;
  latest: write_index_t;
  gone: boolean;
  picked_now: boolean;
  outcome: outcome_t;
  hold: boolean;
  chain: boolean;
  reads: array[read_index_t] of boolean;
  any_read: boolean;
  slot_busy: boolean;
  oldest_issued: boolean;
  copying: boolean;
  stage1_sealed: boolean;
  block_next: boolean;
  block_target: write_index_t;
  copied: boolean;
  r: read_index_t;
  w: write_index_t;
  expect: bytes_t;
begin
  -- urgency and the oldest urgent entry, from registered state
  has_oldest := false;
  oldest_is_write := false;
  oldest_eligible := false;
  for q: read_index_t do
    if urgent_read(q) & (!has_oldest | read_queue[q].age < oldest_age) then
      has_oldest := true;
      oldest_is_write := false;
      oldest_read := q;
      oldest_age := read_queue[q].age;
      oldest_address := read_queue[q].address;
      oldest_eligible := read_eligible(q);
    endif;
  end;
  for v: write_index_t do
    if urgent_write(v) & (!has_oldest | write_queue[v].age < oldest_age) then
      has_oldest := true;
      oldest_is_write := true;
      oldest_write := v;
      oldest_age := write_queue[v].age;
      oldest_address := write_queue[v].address;
      oldest_eligible := write_eligible(v);
    endif;
  end;
  if !has_oldest | oldest_is_write then undefine oldest_read; endif;
  if !has_oldest | !oldest_is_write then undefine oldest_write; endif;

  -- scheduler stage 1
  mode_reads := false;
  mode_writes := false;
  own_urgent := false;
  waiting_writes := 0;
  for q: read_index_t do
    next_ready_read[q] := read_eligible(q) & hits(read_queue[q].address);
    if read_eligible(q) & !kept_from(READ_MODE, read_queue[q].address) then
      mode_reads := true;
    endif;
    if mode = READ_MODE & urgent_read(q) & read_eligible(q)
       & (!BATCH_WITHOUT_PRE | !bank.open | hits(read_queue[q].address)) then
      own_urgent := true;
    endif;
  end;
  for v: write_index_t do
    next_ready_write[v] := write_eligible(v) & hits(write_queue[v].address);
    if write_eligible(v) & !kept_from(WRITE_MODE, write_queue[v].address) then
      mode_writes := true;
    endif;
    if mode = WRITE_MODE & urgent_write(v) & write_eligible(v)
       & (!BATCH_WITHOUT_PRE | !bank.open | hits(write_queue[v].address)) then
      own_urgent := true;
    endif;
    if write_queue[v].valid & !write_queue[v].issued then waiting_writes := waiting_writes + 1; endif;
  end;
  queued_writes := waiting_writes > 0;

  -- mode
  may_end := (mode_cas > 0 | mode_cycles >= ROW_CYCLE)
           & !(mode_urgent & mode_cas < MIN_BATCH & own_urgent);
  next_mode := mode;
  if mode = READ_MODE then
    if has_oldest & !oldest_is_write then
      -- held for the oldest urgent entry
    elsif !mode_reads & waiting_writes > 0 then
      next_mode := WRITE_MODE;
    elsif has_oldest & may_end then
      next_mode := WRITE_MODE;
    elsif waiting_writes >= HIGH_WATERMARK then
      next_mode := WRITE_MODE;
    endif;
  else
    if has_oldest & oldest_is_write then
      -- held for the oldest urgent entry
    elsif !mode_writes then
      next_mode := READ_MODE;
    elsif has_oldest & may_end then
      next_mode := READ_MODE;
    elsif mode_cas >= MIN_BATCH & waiting_writes <= LOW_WATERMARK then
      next_mode := READ_MODE;
    endif;
  endif;

  -- row command: the oldest urgent entry first, then the oldest entry of
  -- the next mode's queue, and a row is opened only for such an entry
  row_command := NO_ROW_COMMAND;
  row_urgent := false;
  fast_path := false;
  has_target := false;
  pending_hit := false;
  idle_row := true;
  if has_oldest & oldest_eligible then
    has_target := true;
    target_address := oldest_address;
    target_age := oldest_age;
    if hits(oldest_address) then pending_hit := true; endif;
  endif;
  for q: read_index_t do
    if read_eligible(q) & hits(read_queue[q].address) then idle_row := false; endif;
    if next_mode = READ_MODE & read_eligible(q) then
      if hits(read_queue[q].address) then pending_hit := true; endif;
      if !has_target | read_queue[q].age < target_age then
        has_target := true;
        target_address := read_queue[q].address;
        target_age := read_queue[q].age;
      endif;
    endif;
  end;
  for v: write_index_t do
    if write_eligible(v) & hits(write_queue[v].address) then idle_row := false; endif;
    if next_mode = WRITE_MODE & write_eligible(v) then
      if hits(write_queue[v].address) then pending_hit := true; endif;
      if !has_target | write_queue[v].age < target_age then
        has_target := true;
        target_address := write_queue[v].address;
        target_age := write_queue[v].age;
      endif;
    endif;
  end;

  if row_timing then
    if has_oldest & oldest_eligible & !hits(oldest_address) then
      row_urgent := true;
      if bank.open then
        row_command := PRECHARGE;
      else
        row_command := ACTIVATE;
        row_address := oldest_address;
        row_for := oldest_is_write ? WRITE_MODE : READ_MODE;
      endif;
    elsif has_target & !bank.open then
      row_command := ACTIVATE;
      row_address := target_address;
      row_for := next_mode;
    elsif has_target & !hits(target_address) & !bank.kept & !pending_hit then
      row_command := PRECHARGE;
    elsif timeout & idle_row then
      row_command := PRECHARGE;
    elsif !has_target & !bank.open & mode = READ_MODE & !queued_writes
          & (arrival = 1 | arrival = 2 | arrival = 7) then
      -- fast path ACT for the arbiter's read
      fast_path := true;
      row_command := ACTIVATE;
      row_address := arrival = 7 ? 1 : 0;
      row_for := READ_MODE;
    endif;
  endif;

  -- insertion stage 1 compare, from registered state
  compared := stage1;
  if stage1.valid then
    compared.has_latest := false;
    undefine compared.latest;
    for v: write_index_t do
      if write_queue[v].valid & !write_queue[v].issued & write_queue[v].latest
         & write_queue[v].address = stage1.address then
        compared.has_latest := true;
        compared.latest := v;
        stage1_sealed := sealed(v);
      endif;
    end;
    for q: read_index_t do
      compared.reads[q] := read_queue[q].valid & read_queue[q].address = stage1.address;
    end;
  endif;

  -- scheduler stage 2 CAS pick, urgent first, then a held-on write, then
  -- oldest. The bank takes one command a cycle, so the oldest urgent
  -- entry's row command goes first.
  pick.command := NO_COMMAND;
  found := false;
  if timing & !row_urgent & !fast_path & mode = READ_MODE then
    for q: read_index_t do
      if read_candidate(q)
         & (!found
            | (urgent_read(q) & !best_urgent)
            | (urgent_read(q) = best_urgent & read_queue[q].age < best_age)) then
        found := true;
        best_urgent := urgent_read(q);
        best_age := read_queue[q].age;
        pick.command := READ_COMMAND;
        pick.read := q;
      endif;
    end;
  elsif timing & !row_urgent & !fast_path & mode = WRITE_MODE then
    for v: write_index_t do
      if write_candidate(v)
         & (!found
            | (urgent_write(v) & !best_urgent)
            | (urgent_write(v) = best_urgent & held_on(v) & !best_first)
            | (urgent_write(v) = best_urgent & held_on(v) = best_first
               & write_queue[v].age < best_age)) then
        found := true;
        best_urgent := urgent_write(v);
        best_first := held_on(v);
        best_age := write_queue[v].age;
        pick.command := WRITE_COMMAND;
        pick.write := v;
      endif;
    end;
  endif;
  if pick.command != NO_COMMAND & !row_urgent then
    row_command := NO_ROW_COMMAND;
  endif;

  -- insertion stage 2 decision, from registered state and the bypass only
  outcome := NO_PIECE;
  if stage2.valid then
    has_latest := stage2.has_latest;
    if has_latest then latest := stage2.latest; endif;
    if (previous_outcome = WRITE_ENTRY | previous_outcome = MERGED)
       & write_queue[previous_write].address = stage2.address then
      has_latest := true;
      latest := previous_write;
    endif;
    gone := has_latest & write_queue[latest].issued;

    if !stage2.is_write then
      hold := false;
      if !has_latest | gone then
        outcome := READ_ENTRY;
      elsif covers(write_queue[latest].mask, stage2.mask) & !sealed(latest)
            & (!STAGE1_BLOCK | (blocked & blocked_write = latest)) then
        outcome := FORWARDED;
      else
        outcome := READ_ENTRY;
        hold := true;
      endif;
    else
      any_read := false;
      for q: read_index_t do
        reads[q] := stage2.reads[q]
                  & !(last_pick.command = READ_COMMAND & last_pick.read = q);
        if previous_outcome = READ_ENTRY & previous_read = q
           & read_queue[q].address = stage2.address then
          reads[q] := true;
        endif;
        if reads[q] then any_read := true; endif;
      end;
      chain := false;
      if has_latest & !gone & is_full(stage2.mask) & pins(latest) = 0 & !sealed(latest)
         & !any_read & (!STAGE1_BLOCK | (blocked & blocked_write = latest)) then
        outcome := MERGED;
      else
        outcome := WRITE_ENTRY;
        chain := has_latest & !gone;
      endif;
    endif;

    -- a pin or merge blocks this cycle's pick of its write
    picked_now := has_latest & pick.command = WRITE_COMMAND & pick.write = latest;
    assert !STAGE1_BLOCK | !((outcome = FORWARDED | outcome = MERGED) & picked_now)
      "pin or merge into a write picked in the same cycle";
    if (outcome = FORWARDED | outcome = MERGED) & picked_now then
      pick.command := NO_COMMAND;
      undefine pick.write;
    endif;
  endif;

  copying := forwards[0].valid;

  -- write data fetch for the write picked last cycle, and the clearing of
  -- dependencies on last cycle's pick that insertion could not see
  slot_busy := false;
  if last_pick.command = WRITE_COMMAND then
    w := last_pick.write;
    assert write_queue[w].valid & write_queue[w].issued "write data fetch for an entry that was not issued";
    for b: byte_t do
      if write_queue[w].mask[b] then device[write_queue[w].address][b] := write_queue[w].data[b]; endif;
    end;
    free_write(w);
    slot_busy := true;
    for q: read_index_t do
      if read_queue[q].valid & read_queue[q].held & read_queue[q].hold_on = w then
        read_queue[q].held := false;
        undefine read_queue[q].hold_on;
      endif;
    end;
    for v: write_index_t do
      if write_queue[v].valid & write_queue[v].chained & write_queue[v].predecessor = w then
        write_queue[v].chained := false;
        undefine write_queue[v].predecessor;
      endif;
    end;
  elsif last_pick.command = READ_COMMAND then
    for v: write_index_t do
      if write_queue[v].valid then write_queue[v].war[last_pick.read] := false; endif;
    end;
  endif;

  -- forward engine
  copied := forwards[0].valid & port_free & !slot_busy;
  if copied then
    w := forwards[0].source;
    assert write_queue[w].valid "forward copy from a write slot that has been freed";
    for b: byte_t do
      if !isundefined(forwards[0].expect[b]) then
        assert write_queue[w].data[b] = forwards[0].expect[b] "forwarded bytes are not the latest write";
      endif;
    end;
    for g: forward_slot_t do
      if g < LINE_COUNT - 1 then
        forwards[g] := forwards[g + 1];
      endif;
    end;
    undefine forwards[LINE_COUNT - 1];
    forwards[LINE_COUNT - 1].valid := false;
  endif;

  -- apply the CAS
  oldest_issued := false;
  if pick.command = READ_COMMAND then
    r := pick.read;
    assert hits(read_queue[r].address) "CAS to a row that is not open";
    assert !exists v: write_index_t do
      write_queue[v].valid & !write_queue[v].issued & write_queue[v].address = read_queue[r].address
      & write_queue[v].age < read_queue[r].age
    end "read passes an older write";
    for b: byte_t do
      if !isundefined(read_queue[r].expect[b]) then
        assert device[read_queue[r].address][b] = read_queue[r].expect[b]
          "read returned bytes other than the latest write ahead of it";
      endif;
    end;
    if has_oldest & !oldest_is_write & oldest_read = r then oldest_issued := true; endif;
    for v: write_index_t do
      if write_queue[v].valid then write_queue[v].war[r] := false; endif;
    end;
    free_read(r);
    bank.kept := false;
    undefine bank.kept_for;
  elsif pick.command = WRITE_COMMAND then
    w := pick.write;
    assert hits(write_queue[w].address) "CAS to a row that is not open";
    assert pins(w) = 0 "pinned write issues before its forward copy";
    assert !exists v: write_index_t do
      write_queue[v].valid & !write_queue[v].issued & v != w
      & write_queue[v].address = write_queue[w].address & write_queue[v].age < write_queue[w].age
    end "write passes an older write";
    assert !exists q: read_index_t do
      read_queue[q].valid & read_queue[q].address = write_queue[w].address
      & read_queue[q].age < write_queue[w].age
    end "write passes an older read";
    if has_oldest & oldest_is_write & oldest_write = w then oldest_issued := true; endif;
    write_queue[w].issued := true;
    write_queue[w].latest := false;
    for q: read_index_t do
      if read_queue[q].valid & read_queue[q].held & read_queue[q].hold_on = w then
        read_queue[q].held := false;
        undefine read_queue[q].hold_on;
      endif;
    end;
    for v: write_index_t do
      if write_queue[v].valid & write_queue[v].chained & write_queue[v].predecessor = w then
        write_queue[v].chained := false;
        undefine write_queue[v].predecessor;
      endif;
    end;
    bank.kept := false;
    undefine bank.kept_for;
  endif;

  -- apply the row command
  if pick.command != NO_COMMAND then unused_act := false; endif;
  if row_command = PRECHARGE then
    assert !unused_act | row_urgent "row closed before a CAS used it";
    unused_act := false;
    undefine bank;
    bank.open := false;
    bank.kept := false;
  elsif row_command = ACTIVATE then
    assert !bank.open "ACT to an open bank";
    assert row_for = next_mode | row_urgent | fast_path "row opened for an entry whose CAS cannot follow";
    bank.open := true;
    bank.row := row_address;
    bank.kept := true;
    bank.kept_for := row_for;
    unused_act := true;
  endif;

  -- apply insertion stage 2
  if stage2.valid & stage2.is_write then
    for b: byte_t do
      if stage2.mask[b] then reference[stage2.address][b] := stage2.data[b]; endif;
    end;
  endif;
  undefine previous_read;
  undefine previous_write;
  previous_outcome := outcome;
  if outcome = READ_ENTRY then
    for b: byte_t do
      expect[b] := reference[stage2.address][b];
      if !stage2.mask[b] then undefine expect[b]; endif;
    end;
    -- a slot freed by this cycle's pick is not handed out
    found := false;
    for q: read_index_t do
      if !found & !read_queue[q].valid & !(pick.command = READ_COMMAND & pick.read = q) then
        r := q;
        found := true;
      endif;
    end;
    assert found "read queue overflow";
    read_queue[r].valid := true;
    read_queue[r].address := stage2.address;
    read_queue[r].held := hold;
    if hold then read_queue[r].hold_on := latest; endif;
    read_queue[r].expect := expect;
    read_queue[r].age := entry_count() - 1;
    previous_read := r;
  elsif outcome = FORWARDED then
    for b: byte_t do
      expect[b] := reference[stage2.address][b];
      if !stage2.mask[b] then undefine expect[b]; endif;
    end;
    found := false;
    for g: forward_slot_t do
      if !found & !forwards[g].valid then
        forwards[g].valid := true;
        forwards[g].source := latest;
        forwards[g].expect := expect;
        found := true;
      endif;
    end;
    assert found "forward list overflow";
    if PIN_MASKS_NEXT_PICK then next_ready_write[latest] := false; endif;
  elsif outcome = MERGED then
    write_queue[latest].mask := stage2.mask;
    write_queue[latest].data := stage2.data;
    previous_write := latest;
  elsif outcome = WRITE_ENTRY then
    if has_latest & !gone then
      write_queue[latest].latest := false;
    endif;
    found := false;
    for v: write_index_t do
      if !found & !write_queue[v].valid then w := v; found := true; endif;
    end;
    assert found "write queue overflow";
    write_queue[w].valid := true;
    write_queue[w].issued := false;
    write_queue[w].address := stage2.address;
    write_queue[w].mask := stage2.mask;
    write_queue[w].data := stage2.data;
    write_queue[w].latest := true;
    write_queue[w].chained := chain;
    if chain then write_queue[w].predecessor := latest; endif;
    for q: read_index_t do
      write_queue[w].war[q] := reads[q] & (CHAIN_LOADS_WAR | !chain);
    end;
    write_queue[w].age := entry_count() - 1;
    previous_write := w;
  endif;

  -- stage 1 block for the next cycle, on the slot that stage 2 wrote when
  -- it went to the same address
  block_next := false;
  if STAGE1_BLOCK & stage1.valid then
    if (outcome = WRITE_ENTRY | outcome = MERGED) & stage2.address = stage1.address then
      block_next := true;
      block_target := previous_write;
    elsif compared.has_latest & !stage1_sealed then
      block_next := true;
      block_target := compared.latest;
    endif;
    if block_next then
      if stage1.is_write then
        block_next := is_full(stage1.mask);
      else
        block_next := covers(write_queue[block_target].mask, stage1.mask);
      endif;
    endif;
  endif;

  -- oldest urgent entry issues within the bound, counted in cycles in
  -- which timing held nothing back and a pending forward copy went ahead
  if !PROGRESS_CHECK | !has_oldest | oldest_issued then
    waiting := 0;
  elsif timing & row_timing & (!copying | copied) then
    assert waiting + 1 < PROGRESS_BOUND "oldest urgent entry waits past the bound";
    waiting := waiting + 1;
  endif;

  -- mode registers
  if next_mode != mode then
    mode_cas := 0;
    mode_cycles := 0;
    mode_urgent := has_oldest & (oldest_is_write = (next_mode = WRITE_MODE));
  else
    if pick.command != NO_COMMAND & mode_cas < MIN_BATCH then mode_cas := mode_cas + 1; endif;
    if mode_cas > 0 then
      mode_cycles := 0;
    elsif mode_cycles < ROW_CYCLE then
      mode_cycles := mode_cycles + 1;
    endif;
    if mode_cas >= MIN_BATCH then mode_urgent := false; endif;
  endif;
  mode := next_mode;

  -- registers of both pipelines
  ready_read := next_ready_read;
  ready_write := next_ready_write;
  last_pick := pick;
  blocked := block_next;
  if block_next then blocked_write := block_target; else undefine blocked_write; endif;
  last_precharge := row_command = PRECHARGE;
  stage2 := compared;
  undefine stage1;
  stage1.valid := false;
  if arrival != 0 then
    stage1.valid := true;
    stage1.is_write := arrival >= 3 & arrival != 7;
    stage1.address := arrival >= 7 ? 1 : 0;
    stage1.mask[0] := true;
    stage1.mask[1] := arrival = 2 | arrival >= 5;
    if stage1.is_write then
      for b: byte_t do
        if stage1.mask[b] then
          stage1.data[b] := arrival = 8 ? 1 : (arrival - 3) % 2;
        endif;
      end;
    endif;
  endif;
  if ageing then aged := aged + 1; endif;
end;
end;

startstate
begin
  for r: read_index_t do
    undefine read_queue[r];
    read_queue[r].valid := false;
    ready_read[r] := false;
  end;
  for w: write_index_t do
    undefine write_queue[w];
    write_queue[w].valid := false;
    ready_write[w] := false;
  end;
  undefine stage1;
  stage1.valid := false;
  undefine stage2;
  stage2.valid := false;
  previous_outcome := NO_PIECE;
  undefine previous_read;
  undefine previous_write;
  for f: forward_slot_t do
    undefine forwards[f];
    forwards[f].valid := false;
  end;
  undefine last_pick;
  last_pick.command := NO_COMMAND;
  blocked := false;
  undefine blocked_write;
  last_precharge := false;
  undefine bank;
  bank.open := false;
  bank.kept := false;
  unused_act := false;
  mode := READ_MODE;
  mode_cas := 0;
  mode_cycles := 0;
  mode_urgent := false;
  aged := 0;
  waiting := 0;
  for a: address_t do
    for b: byte_t do
      device[a][b] := 0;
      reference[a][b] := 0;
    end;
  end;
end;

invariant "write queue flushes to the reference"
  forall a: address_t do forall b: byte_t do reference[a][b] = flushed(a, b) end end;

invariant "one latest write per address, the youngest waiting"
  forall w: write_index_t do
    (write_queue[w].valid & !write_queue[w].issued) ->
      (write_queue[w].latest
       = !exists v: write_index_t do
            write_queue[v].valid & !write_queue[v].issued
            & write_queue[v].address = write_queue[w].address
            & write_queue[v].age > write_queue[w].age
          end)
  end;

-- a dependency on last cycle's pick is cleared in the cycle after it
invariant "dependencies point at older waiting entries"
  (forall w: write_index_t do
     (write_queue[w].valid & !write_queue[w].issued) ->
       ((write_queue[w].chained ->
           (write_queue[write_queue[w].predecessor].valid
            & write_queue[write_queue[w].predecessor].address = write_queue[w].address
            & write_queue[write_queue[w].predecessor].age < write_queue[w].age
            & (!write_queue[write_queue[w].predecessor].issued
               | (last_pick.command = WRITE_COMMAND
                  & last_pick.write = write_queue[w].predecessor))))
        & forall r: read_index_t do
            write_queue[w].war[r] ->
              ((read_queue[r].valid & read_queue[r].address = write_queue[w].address
                & read_queue[r].age < write_queue[w].age)
               | (last_pick.command = READ_COMMAND & last_pick.read = r))
          end)
   end)
  & (forall r: read_index_t do
       (read_queue[r].valid & read_queue[r].held) ->
         (write_queue[read_queue[r].hold_on].valid
          & write_queue[read_queue[r].hold_on].address = read_queue[r].address
          & write_queue[read_queue[r].hold_on].age < read_queue[r].age
          & (!write_queue[read_queue[r].hold_on].issued
             | (last_pick.command = WRITE_COMMAND & last_pick.write = read_queue[r].hold_on)))
     end)
  & (forall f: forward_slot_t do
       forwards[f].valid -> write_queue[forwards[f].source].valid
     end);

invariant "dependencies of an aged entry are aged"
  (forall w: write_index_t do
     urgent_write(w) ->
       ((write_queue[w].chained -> write_queue[write_queue[w].predecessor].age < aged)
        & forall r: read_index_t do
            (write_queue[w].war[r] & read_queue[r].valid) -> read_queue[r].age < aged
          end)
   end)
  & (forall r: read_index_t do
       (urgent_read(r) & read_queue[r].held) -> write_queue[read_queue[r].hold_on].age < aged
     end);

liveness "everything drains"
  !DRAIN_CHECK
  | ((forall r: read_index_t do !read_queue[r].valid end)
     & (forall w: write_index_t do !write_queue[w].valid end)
     & (forall f: forward_slot_t do !forwards[f].valid end)
     & !stage1.valid & !stage2.valid);
