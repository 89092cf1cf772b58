const
  PORT_COUNT: 2;
  TAG_COUNT: 2;
  ID_COUNT: 2;
  ADDRESS_COUNT: 1;
  READ_DEPTH: 2;
  WRITE_DEPTH: 2;
  ENTRY_COUNT: 4;

  -- a chained write also waits for every queued read to its address
  CHAIN_LOADS_WAR: true;

type
  port_t: scalarset(PORT_COUNT);
  tag_t: scalarset(TAG_COUNT);
  id_t: scalarset(ID_COUNT);
  address_t: scalarset(ADDRESS_COUNT);
  byte_t: 0..1;
  value_t: 0..1;
  mask_code_t: 1..3;
  mask_t: array[byte_t] of boolean;
  bytes_t: array[byte_t] of value_t;
  read_index_t: scalarset(READ_DEPTH);
  write_index_t: scalarset(WRITE_DEPTH);
  age_t: 0..ENTRY_COUNT - 1;
  tag_rank_t: 0..TAG_COUNT - 1;

  read_entry_t: record
    valid: boolean;
    address: address_t;
    held: boolean;
    hold_on: write_index_t;
    port: port_t;
    tag: tag_t;
    age: age_t;
  end;

  write_entry_t: record
    valid: boolean;
    address: address_t;
    mask: mask_t;
    data: bytes_t;
    latest: boolean;
    war: array[read_index_t] of boolean;
    chained: boolean;
    predecessor: write_index_t;
    age: age_t;
  end;

  -- expect is undefined for bytes the piece does not need
  port_tag_t: record
    valid: boolean;
    id: id_t;
    chained: boolean;
    predecessor: tag_t;
    expect: bytes_t;
    filled: boolean;
    forwarding: boolean;
    source: write_index_t;
    rank: tag_rank_t;
  end;

var
  read_queue: array[read_index_t] of read_entry_t;
  write_queue: array[write_index_t] of write_entry_t;
  tags: array[port_t] of array[tag_t] of port_tag_t;
  device: array[address_t] of bytes_t;
  reference: array[address_t] of bytes_t;

function mask_of(code: mask_code_t): mask_t;
var mask: mask_t;
begin
  mask[0] := code % 2 = 1;
  mask[1] := code / 2 = 1;
  return mask;
end;

function covers(have: mask_t; need: mask_t): boolean;
begin
  return forall b: byte_t do need[b] -> have[b] end;
end;

function is_full(mask: mask_t): boolean;
begin
  return forall b: byte_t do mask[b] end;
end;

function entry_count(): 0..ENTRY_COUNT;
var count: 0..ENTRY_COUNT;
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

-- ages stay dense so that equal queues give equal states
procedure remove_age(age: age_t);
begin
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

function has_latest(address: address_t): boolean;
begin
  return exists w: write_index_t do
    write_queue[w].valid & write_queue[w].address = address & write_queue[w].latest
  end;
end;

function latest_of(address: address_t): write_index_t;
begin
  for w: write_index_t do
    if write_queue[w].valid & write_queue[w].address = address & write_queue[w].latest then
      return w;
    endif;
  end;
  error "no latest write";
end;

function read_matches(address: address_t): boolean;
begin
  return exists r: read_index_t do
    read_queue[r].valid & read_queue[r].address = address
  end;
end;

function pinned(w: write_index_t): boolean;
begin
  return exists p: port_t do exists t: tag_t do
    tags[p][t].valid & tags[p][t].forwarding & tags[p][t].source = w
  end end;
end;

function write_eligible(w: write_index_t): boolean;
begin
  return write_queue[w].valid
       & !write_queue[w].chained
       & !pinned(w)
       & forall r: read_index_t do !write_queue[w].war[r] end;
end;

function flushed(a: address_t; b: byte_t): value_t;
var value: value_t;
begin
  value := device[a][b];
  for age: age_t do
    for w: write_index_t do
      if write_queue[w].valid & write_queue[w].age = age
         & write_queue[w].address = a & write_queue[w].mask[b] then
        value := write_queue[w].data[b];
      endif;
    end;
  end;
  return value;
end;

-- R sequencer, RREADY held high
procedure read_out(p: port_t);
var
  progress: boolean;
  rank: tag_rank_t;
begin
  progress := true;
  while progress do
    progress := false;
    for t: tag_t do
      if tags[p][t].valid & tags[p][t].filled & !tags[p][t].chained then
        assert !exists u: tag_t do
          tags[p][u].valid & tags[p][u].id = tags[p][t].id & tags[p][u].rank < tags[p][t].rank
        end "read data leaves ahead of an older piece of its ID";
        rank := tags[p][t].rank;
        for u: tag_t do
          if tags[p][u].valid & tags[p][u].chained & tags[p][u].predecessor = t then
            tags[p][u].chained := false;
            undefine tags[p][u].predecessor;
          endif;
        end;
        undefine tags[p][t];
        tags[p][t].valid := false;
        for u: tag_t do
          if tags[p][u].valid & tags[p][u].rank > rank then
            tags[p][u].rank := tags[p][u].rank - 1;
          endif;
        end;
        progress := true;
      endif;
    end;
  end;
end;

-- return line fill, checked against the reference
procedure fill(p: port_t; t: tag_t; data: bytes_t);
begin
  assert tags[p][t].valid "data for a port tag that is not outstanding";
  assert !tags[p][t].filled "second data for one port tag";
  for b: byte_t do
    if !isundefined(tags[p][t].expect[b]) then
      assert data[b] = tags[p][t].expect[b] "read returned bytes other than the latest write ahead of it";
    endif;
  end;
  tags[p][t].filled := true;
  tags[p][t].forwarding := false;
  undefine tags[p][t].source;
  undefine tags[p][t].expect;
  read_out(p);
end;

-- port sends a read piece

ruleset p: port_t; a: address_t; n: mask_code_t; i: id_t do
rule "read piece"
  (exists t: tag_t do !tags[p][t].valid end)
  & (exists r: read_index_t do !read_queue[r].valid end)
==>
var
  t: tag_t;
  r: read_index_t;
  w: write_index_t;
  need: mask_t;
  rank: 0..TAG_COUNT;
  found: boolean;
begin
  need := mask_of(n);

  -- port tag, chained behind the youngest outstanding tag of its ID
  rank := 0;
  for u: tag_t do
    if tags[p][u].valid then rank := rank + 1; endif;
  end;
  found := false;
  for u: tag_t do
    if !found & !tags[p][u].valid then t := u; found := true; endif;
  end;
  tags[p][t].valid := true;
  tags[p][t].id := i;
  tags[p][t].chained := false;
  for u: tag_t do
    if u != t & tags[p][u].valid & tags[p][u].id = i then
      if !tags[p][t].chained then
        tags[p][t].chained := true;
        tags[p][t].predecessor := u;
      elsif tags[p][u].rank > tags[p][tags[p][t].predecessor].rank then
        tags[p][t].predecessor := u;
      endif;
    endif;
  end;
  for b: byte_t do
    if need[b] then tags[p][t].expect[b] := reference[a][b]; endif;
  end;
  tags[p][t].filled := false;
  tags[p][t].forwarding := false;
  tags[p][t].rank := rank;

  -- forward from a covering latest write
  if has_latest(a) then
    w := latest_of(a);
    if covers(write_queue[w].mask, need) then
      tags[p][t].forwarding := true;
      tags[p][t].source := w;
      return;
    endif;
  endif;

  -- clean or held read entry
  found := false;
  for q: read_index_t do
    if !found & !read_queue[q].valid then r := q; found := true; endif;
  end;
  read_queue[r].valid := true;
  read_queue[r].address := a;
  read_queue[r].port := p;
  read_queue[r].tag := t;
  read_queue[r].age := entry_count() - 1;
  read_queue[r].held := has_latest(a);
  if read_queue[r].held then
    read_queue[r].hold_on := latest_of(a);
  endif;
end;
end;

-- port sends a write piece

ruleset a: address_t; m: mask_code_t; d: value_t do
rule "write piece"
  exists w: write_index_t do !write_queue[w].valid end
==>
var
  mask: mask_t;
  data: bytes_t;
  w: write_index_t;
  latest: write_index_t;
  chained: boolean;
  found: boolean;
begin
  mask := mask_of(m);
  for b: byte_t do
    data[b] := mask[b] ? d : 0;
  end;

  for b: byte_t do
    if mask[b] then reference[a][b] := data[b]; endif;
  end;

  -- full overwrite merge
  chained := has_latest(a);
  if chained then
    latest := latest_of(a);
    if is_full(mask) & !pinned(latest) & !read_matches(a) then
      write_queue[latest].mask := mask;
      write_queue[latest].data := data;
      return;
    endif;
    write_queue[latest].latest := false;
  endif;

  -- new entry, chained behind the old latest
  found := false;
  for q: write_index_t do
    if !found & !write_queue[q].valid then w := q; found := true; endif;
  end;
  write_queue[w].valid := true;
  write_queue[w].address := a;
  write_queue[w].mask := mask;
  write_queue[w].data := data;
  write_queue[w].latest := true;
  write_queue[w].chained := chained;
  if chained then
    write_queue[w].predecessor := latest;
  endif;
  write_queue[w].age := entry_count() - 1;
  for r: read_index_t do
    write_queue[w].war[r] := read_queue[r].valid
                           & read_queue[r].address = a
                           & (CHAIN_LOADS_WAR | !chained);
  end;
end;
end;

-- scheduler issues a read

ruleset r: read_index_t do
rule "read command"
  read_queue[r].valid & !read_queue[r].held
==>
var
  a: address_t;
  age: age_t;
begin
  a := read_queue[r].address;
  age := read_queue[r].age;
  assert !exists w: write_index_t do
    write_queue[w].valid & write_queue[w].address = a & write_queue[w].age < age
  end "read passes an older write to its address";

  for w: write_index_t do
    if write_queue[w].valid then
      write_queue[w].war[r] := false;
    endif;
  end;
  fill(read_queue[r].port, read_queue[r].tag, device[a]);
  undefine read_queue[r];
  read_queue[r].valid := false;
  remove_age(age);
end;
end;

-- scheduler issues a write

ruleset w: write_index_t do
rule "write command"
  write_eligible(w)
==>
var
  a: address_t;
  age: age_t;
begin
  a := write_queue[w].address;
  age := write_queue[w].age;
  assert !exists v: write_index_t do
    write_queue[v].valid & v != w & write_queue[v].address = a & write_queue[v].age < age
  end "write passes an older write to its address";
  assert !exists r: read_index_t do
    read_queue[r].valid & read_queue[r].address = a & read_queue[r].age < age
  end "write passes an older read to its address";

  for b: byte_t do
    if write_queue[w].mask[b] then device[a][b] := write_queue[w].data[b]; endif;
  end;

  -- release held reads and the WAW successor
  for r: read_index_t do
    if read_queue[r].valid & read_queue[r].held & read_queue[r].hold_on = w then
      read_queue[r].held := false;
      undefine read_queue[r].hold_on;
    endif;
  end;
  for v: write_index_t do
    if write_queue[v].valid & write_queue[v].chained & write_queue[v].predecessor = w then
      write_queue[v].chained := false;
      undefine write_queue[v].predecessor;
    endif;
  end;
  undefine write_queue[w];
  write_queue[w].valid := false;
  remove_age(age);
end;
end;

-- forward engine copies a write slot into a return line

ruleset p: port_t; t: tag_t do
rule "forward copy"
  tags[p][t].valid & tags[p][t].forwarding
==>
var
  w: write_index_t;
begin
  w := tags[p][t].source;
  assert write_queue[w].valid "forward from a write that has left the queue";
  fill(p, t, write_queue[w].data);
end;
end;

startstate
begin
  for r: read_index_t do
    undefine read_queue[r];
    read_queue[r].valid := false;
  end;
  for w: write_index_t do
    undefine write_queue[w];
    write_queue[w].valid := false;
  end;
  for p: port_t do
    for t: tag_t do
      undefine tags[p][t];
      tags[p][t].valid := false;
    end;
  end;
  for a: address_t do
    for b: byte_t do
      device[a][b] := 0;
      reference[a][b] := 0;
    end;
  end;
end;

invariant "write queue flushes to the reference"
  forall a: address_t do
    forall b: byte_t do
      reference[a][b] = flushed(a, b)
    end
  end;

invariant "one latest write per address, the youngest"
  forall w: write_index_t do
    write_queue[w].valid ->
      (write_queue[w].latest
       = !exists v: write_index_t do
            write_queue[v].valid & write_queue[v].address = write_queue[w].address
            & write_queue[v].age > write_queue[w].age
          end)
  end;

invariant "dependencies point at older entries"
  (forall w: write_index_t do
     write_queue[w].valid ->
       ((write_queue[w].chained ->
           (write_queue[write_queue[w].predecessor].valid
            & write_queue[write_queue[w].predecessor].address = write_queue[w].address
            & write_queue[write_queue[w].predecessor].age < write_queue[w].age))
        & forall r: read_index_t do
            write_queue[w].war[r] -> (read_queue[r].valid & read_queue[r].age < write_queue[w].age)
          end)
   end)
  & (forall r: read_index_t do
       (read_queue[r].valid & read_queue[r].held) ->
         (write_queue[read_queue[r].hold_on].valid
          & write_queue[read_queue[r].hold_on].address = read_queue[r].address
          & write_queue[read_queue[r].hold_on].age < read_queue[r].age)
     end);

-- every command removes work and none adds any, so a state that can always
-- fire one drains once the ports stop sending
invariant "some command can always fire"
  ((forall r: read_index_t do !read_queue[r].valid end)
   & (forall w: write_index_t do !write_queue[w].valid end)
   & (forall p: port_t do forall t: tag_t do !tags[p][t].valid end end))
  | (exists r: read_index_t do read_queue[r].valid & !read_queue[r].held end)
  | (exists w: write_index_t do write_eligible(w) end)
  | (exists p: port_t do exists t: tag_t do tags[p][t].valid & tags[p][t].forwarding end end);
