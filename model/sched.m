const
  READ_DEPTH: 2;
  WRITE_DEPTH: 2;
  LINE_COUNT: 2;
  ENTRY_COUNT: 4;
  HIGH_WATERMARK: 2;
  LOW_WATERMARK: 0;
  MIN_BATCH: 1;

  -- a chained write also waits for every queued read to its address
  CHAIN_LOADS_WAR: true;
  -- a pin also clears the write from the ready vector of the next pick
  PIN_MASKS_NEXT_PICK: true;
  -- only an older eligible urgent read ends write mode, and a mode entered
  -- for an urgent entry is kept until that entry's CAS
  KEEP_URGENT_MODE: true;

type
  byte_t: 0..1;
  value_t: 0..1;
  mask_t: array[byte_t] of boolean;
  bytes_t: array[byte_t] of value_t;
  read_index_t: scalarset(READ_DEPTH);
  write_index_t: scalarset(WRITE_DEPTH);
  age_t: 0..ENTRY_COUNT - 1;
  count_t: 0..ENTRY_COUNT;
  forward_slot_t: 0..LINE_COUNT - 1;
  arrival_t: 0..6;

  command_t: enum { NO_COMMAND, READ_COMMAND, WRITE_COMMAND };
  mode_t: enum { READ_MODE, WRITE_MODE };
  outcome_t: enum { NO_PIECE, READ_ENTRY, FORWARDED, WRITE_ENTRY, MERGED };

  read_entry_t: record
    valid: boolean;
    held: boolean;
    hold_on: write_index_t;
    expect: bytes_t;
    age: age_t;
  end;

  write_entry_t: record
    valid: boolean;
    issued: boolean;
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
  mode: mode_t;
  batch: 0..MIN_BATCH;
  keep: pick_t;
  aged: count_t;
  device: bytes_t;
  reference: bytes_t;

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

-- urgency: age cap, held reads, then down WAR and WAW dependencies
procedure find_urgent(var urgent_read: array[read_index_t] of boolean;
                      var urgent_write: array[write_index_t] of boolean);
begin
  for r: read_index_t do
    urgent_read[r] := read_queue[r].valid & read_queue[r].age < aged;
  end;
  for w: write_index_t do
    urgent_write[w] := write_queue[w].valid & !write_queue[w].issued
                     & (write_queue[w].age < aged
                        | exists r: read_index_t do
                            read_queue[r].valid & read_queue[r].held & read_queue[r].hold_on = w
                          end);
  end;
  for round: 0..WRITE_DEPTH do
    for w: write_index_t do
      if urgent_write[w] then
        for r: read_index_t do
          if write_queue[w].war[r] then urgent_read[r] := true; endif;
        end;
        if write_queue[w].chained then
          urgent_write[write_queue[w].predecessor] := true;
        endif;
      endif;
    end;
  end;
end;

-- stage 2 candidates: registered ready bits less the previous command
function read_candidate(r: read_index_t): boolean;
begin
  return ready_read[r]
       & !(last_pick.command = READ_COMMAND & last_pick.read = r);
end;

function write_candidate(w: write_index_t): boolean;
begin
  return ready_write[w]
       & !(last_pick.command = WRITE_COMMAND & last_pick.write = w);
end;

function any_candidate(): boolean;
begin
  return (mode = READ_MODE & exists r: read_index_t do read_candidate(r) end)
       | (mode = WRITE_MODE & exists w: write_index_t do write_candidate(w) end);
end;

function read_capacity(): boolean;
var count: 0..LINE_COUNT * 3;
begin
  count := 0;
  for r: read_index_t do
    if read_queue[r].valid then count := count + 1; endif;
  end;
  for f: forward_slot_t do
    if forwards[f].valid then count := count + 1; endif;
  end;
  if stage1.valid & !stage1.is_write then count := count + 1; endif;
  if stage2.valid & !stage2.is_write then count := count + 1; endif;
  return count < LINE_COUNT;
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

function flushed(b: byte_t): value_t;
var value: value_t;
begin
  value := device[b];
  for age: age_t do
    for w: write_index_t do
      if write_queue[w].valid & write_queue[w].age = age & write_queue[w].mask[b] then
        value := write_queue[w].data[b];
      endif;
    end;
  end;
  return value;
end;

-- one controller cycle
--   arrival: 0 none, 1 read of byte 0, 2 read of both bytes,
--            3 and 4 write of byte 0 with value 0 or 1, 5 and 6 full write
--   timing: the timing engine allows a CAS in this cycle
--   port_free: the forward engine has the buffer ports in this cycle
--   ageing: the next oldest entry reaches the age cap

ruleset arrival: arrival_t; timing: boolean; port_free: boolean; ageing: boolean do
rule "cycle"
  (arrival = 0 | (arrival <= 2 & read_capacity()) | (arrival >= 3 & write_capacity()))
  & (timing | any_candidate())
  & (port_free | forwards[0].valid)
  & (!ageing | aged < entry_count())
==>
var
  urgent_read: array[read_index_t] of boolean;
  urgent_write: array[write_index_t] of boolean;
  eligible_reads: count_t;
  eligible_writes: count_t;
  waiting_writes: count_t;
  urgent_eligible_write: boolean;
  oldest_urgent_write: write_index_t;
  urgent_eligible_read: boolean;
  oldest_urgent_read: read_index_t;
  any_urgent_read: boolean;
  next_mode: mode_t;
  next_keep: pick_t;
  next_ready_read: array[read_index_t] of boolean;
  next_ready_write: array[write_index_t] of boolean;
  compared: piece_t;
  pick: pick_t;
  best_urgent: boolean;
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
  r: read_index_t;
  w: write_index_t;
  expect: bytes_t;
begin
  -- scheduler stage 1 and mode, from registered state
  find_urgent(urgent_read, urgent_write);
  eligible_reads := 0;
  eligible_writes := 0;
  waiting_writes := 0;
  any_urgent_read := false;
  urgent_eligible_read := false;
  urgent_eligible_write := false;
  for q: read_index_t do
    next_ready_read[q] := read_eligible(q);
    if read_eligible(q) then eligible_reads := eligible_reads + 1; endif;
    if urgent_read[q] then any_urgent_read := true; endif;
    if urgent_read[q] & read_eligible(q) then
      if !urgent_eligible_read | read_queue[q].age < read_queue[oldest_urgent_read].age then
        oldest_urgent_read := q;
      endif;
      urgent_eligible_read := true;
    endif;
  end;
  for v: write_index_t do
    next_ready_write[v] := write_eligible(v);
    if write_eligible(v) then eligible_writes := eligible_writes + 1; endif;
    if write_queue[v].valid & !write_queue[v].issued then waiting_writes := waiting_writes + 1; endif;
    if urgent_write[v] & write_eligible(v) then
      if !urgent_eligible_write | write_queue[v].age < write_queue[oldest_urgent_write].age then
        oldest_urgent_write := v;
      endif;
      urgent_eligible_write := true;
    endif;
  end;

  next_mode := mode;
  next_keep := keep;
  if KEEP_URGENT_MODE & keep.command != NO_COMMAND then
    -- mode held for an urgent entry
  elsif mode = READ_MODE then
    if urgent_eligible_write then
      next_mode := WRITE_MODE;
      if KEEP_URGENT_MODE then
        next_keep.command := WRITE_COMMAND;
        next_keep.write := oldest_urgent_write;
      endif;
    elsif waiting_writes >= HIGH_WATERMARK | (eligible_reads = 0 & waiting_writes > 0) then
      next_mode := WRITE_MODE;
    endif;
  else
    if KEEP_URGENT_MODE then
      if urgent_eligible_read
         & (!urgent_eligible_write
            | read_queue[oldest_urgent_read].age < write_queue[oldest_urgent_write].age) then
        next_mode := READ_MODE;
        next_keep.command := READ_COMMAND;
        next_keep.read := oldest_urgent_read;
      elsif eligible_writes = 0 then
        next_mode := READ_MODE;
      endif;
    elsif eligible_writes = 0 | any_urgent_read then
      next_mode := READ_MODE;
    endif;
    if next_mode = WRITE_MODE & batch >= MIN_BATCH & waiting_writes <= LOW_WATERMARK then
      next_mode := READ_MODE;
    endif;
  endif;

  -- insertion stage 1 compare, from registered state
  compared := stage1;
  if stage1.valid then
    compared.has_latest := false;
    for v: write_index_t do
      if write_queue[v].valid & !write_queue[v].issued & write_queue[v].latest then
        compared.has_latest := true;
        compared.latest := v;
      endif;
    end;
    for q: read_index_t do
      compared.reads[q] := read_queue[q].valid;
    end;
  endif;

  -- scheduler stage 2 pick: urgent first, then oldest
  pick.command := NO_COMMAND;
  found := false;
  if timing & mode = READ_MODE then
    for q: read_index_t do
      if read_candidate(q)
         & (!found
            | (urgent_read[q] & !best_urgent)
            | (urgent_read[q] = best_urgent & read_queue[q].age < best_age)) then
        found := true;
        best_urgent := urgent_read[q];
        best_age := read_queue[q].age;
        pick.command := READ_COMMAND;
        pick.read := q;
      endif;
    end;
  elsif timing & mode = WRITE_MODE then
    for v: write_index_t do
      if write_candidate(v)
         & (!found
            | (urgent_write[v] & !best_urgent)
            | (urgent_write[v] = best_urgent & write_queue[v].age < best_age)) then
        found := true;
        best_urgent := urgent_write[v];
        best_age := write_queue[v].age;
        pick.command := WRITE_COMMAND;
        pick.write := v;
      endif;
    end;
  endif;

  -- insertion stage 2 decision, with the bypass and the pick window
  outcome := NO_PIECE;
  if stage2.valid then
    has_latest := stage2.has_latest;
    if has_latest then latest := stage2.latest; endif;
    if previous_outcome = WRITE_ENTRY | previous_outcome = MERGED then
      has_latest := true;
      latest := previous_write;
    endif;
    gone := has_latest & last_pick.command = WRITE_COMMAND & last_pick.write = latest;
    picked_now := has_latest & pick.command = WRITE_COMMAND & pick.write = latest;

    if !stage2.is_write then
      hold := false;
      if !has_latest | gone then
        outcome := READ_ENTRY;
      elsif covers(write_queue[latest].mask, stage2.mask) then
        outcome := FORWARDED;
      elsif picked_now then
        outcome := READ_ENTRY;
      else
        outcome := READ_ENTRY;
        hold := true;
      endif;
    else
      any_read := false;
      for q: read_index_t do
        reads[q] := stage2.reads[q]
                  & !(last_pick.command = READ_COMMAND & last_pick.read = q)
                  & !(pick.command = READ_COMMAND & pick.read = q);
        if previous_outcome = READ_ENTRY & previous_read = q then reads[q] := true; endif;
        if reads[q] then any_read := true; endif;
      end;
      chain := false;
      if has_latest & !gone & is_full(stage2.mask) & pins(latest) = 0 & !any_read then
        outcome := MERGED;
      else
        outcome := WRITE_ENTRY;
        chain := has_latest & !gone & !picked_now;
      endif;
    endif;

    -- a pin or merge cancels this cycle's pick of its write
    if (outcome = FORWARDED | outcome = MERGED) & picked_now then
      pick.command := NO_COMMAND;
      undefine pick.write;
    endif;
  endif;

  -- write data fetch for the write picked last cycle
  slot_busy := false;
  if last_pick.command = WRITE_COMMAND then
    w := last_pick.write;
    assert write_queue[w].valid & write_queue[w].issued "write data fetch for an entry that was not issued";
    for b: byte_t do
      if write_queue[w].mask[b] then device[b] := write_queue[w].data[b]; endif;
    end;
    free_write(w);
    slot_busy := true;
  endif;

  -- forward engine
  if forwards[0].valid & port_free & !slot_busy then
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

  -- apply the pick
  if pick.command = READ_COMMAND then
    r := pick.read;
    assert !exists v: write_index_t do
      write_queue[v].valid & !write_queue[v].issued & write_queue[v].age < read_queue[r].age
    end "read passes an older write";
    for b: byte_t do
      if !isundefined(read_queue[r].expect[b]) then
        assert device[b] = read_queue[r].expect[b] "read returned bytes other than the latest write ahead of it";
      endif;
    end;
    for v: write_index_t do
      if write_queue[v].valid then write_queue[v].war[r] := false; endif;
    end;
    free_read(r);
  elsif pick.command = WRITE_COMMAND then
    w := pick.write;
    assert pins(w) = 0 "pinned write issues before its forward copy";
    assert !exists v: write_index_t do
      write_queue[v].valid & !write_queue[v].issued & v != w & write_queue[v].age < write_queue[w].age
    end "write passes an older write";
    assert !exists q: read_index_t do
      read_queue[q].valid & read_queue[q].age < write_queue[w].age
    end "write passes an older read";
    write_queue[w].issued := true;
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
    if mode = WRITE_MODE & batch < MIN_BATCH then batch := batch + 1; endif;
  endif;
  if (pick.command = READ_COMMAND & keep.command = READ_COMMAND & pick.read = keep.read)
     | (pick.command = WRITE_COMMAND & keep.command = WRITE_COMMAND & pick.write = keep.write) then
    undefine next_keep;
    next_keep.command := NO_COMMAND;
  endif;

  -- apply insertion stage 2
  if stage2.valid & stage2.is_write then
    for b: byte_t do
      if stage2.mask[b] then reference[b] := stage2.data[b]; endif;
    end;
  endif;
  undefine previous_read;
  undefine previous_write;
  previous_outcome := outcome;
  if outcome = READ_ENTRY then
    for b: byte_t do
      expect[b] := reference[b];
      if !stage2.mask[b] then undefine expect[b]; endif;
    end;
    found := false;
    for q: read_index_t do
      if !found & !read_queue[q].valid then r := q; found := true; endif;
    end;
    assert found "read queue overflow";
    read_queue[r].valid := true;
    read_queue[r].held := hold;
    if hold then read_queue[r].hold_on := latest; endif;
    read_queue[r].expect := expect;
    read_queue[r].age := entry_count() - 1;
    previous_read := r;
  elsif outcome = FORWARDED then
    for b: byte_t do
      expect[b] := reference[b];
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

  -- registers of both pipelines
  ready_read := next_ready_read;
  ready_write := next_ready_write;
  last_pick := pick;
  if next_mode = WRITE_MODE & mode = READ_MODE then batch := 0; endif;
  mode := next_mode;
  keep := next_keep;
  stage2 := compared;
  undefine stage1;
  stage1.valid := false;
  if arrival != 0 then
    stage1.valid := true;
    stage1.is_write := arrival >= 3;
    stage1.mask[0] := true;
    stage1.mask[1] := arrival = 2 | arrival >= 5;
    if arrival >= 3 then
      for b: byte_t do
        if stage1.mask[b] then stage1.data[b] := (arrival - 3) % 2; endif;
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
  undefine keep;
  keep.command := NO_COMMAND;
  mode := READ_MODE;
  batch := 0;
  aged := 0;
  for b: byte_t do
    device[b] := 0;
    reference[b] := 0;
  end;
end;

invariant "write queue flushes to the reference"
  forall b: byte_t do reference[b] = flushed(b) end;

invariant "one latest write, the youngest waiting"
  forall w: write_index_t do
    (write_queue[w].valid & !write_queue[w].issued) ->
      (write_queue[w].latest
       = !exists v: write_index_t do
            write_queue[v].valid & !write_queue[v].issued & write_queue[v].age > write_queue[w].age
          end)
  end;

invariant "dependencies point at older waiting entries"
  (forall w: write_index_t do
     (write_queue[w].valid & !write_queue[w].issued) ->
       ((write_queue[w].chained ->
           (write_queue[write_queue[w].predecessor].valid
            & !write_queue[write_queue[w].predecessor].issued
            & write_queue[write_queue[w].predecessor].age < write_queue[w].age))
        & forall r: read_index_t do
            write_queue[w].war[r] -> (read_queue[r].valid & read_queue[r].age < write_queue[w].age)
          end)
   end)
  & (forall r: read_index_t do
       (read_queue[r].valid & read_queue[r].held) ->
         (write_queue[read_queue[r].hold_on].valid
          & !write_queue[read_queue[r].hold_on].issued
          & write_queue[read_queue[r].hold_on].age < read_queue[r].age)
     end)
  & (forall f: forward_slot_t do
       forwards[f].valid -> write_queue[forwards[f].source].valid
     end);

liveness "everything drains"
  (forall r: read_index_t do !read_queue[r].valid end)
  & (forall w: write_index_t do !write_queue[w].valid end)
  & (forall f: forward_slot_t do !forwards[f].valid end)
  & !stage1.valid & !stage2.valid;
