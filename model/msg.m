-- message level: ports, insertion table, issue and return in any order

const
  PORT_COUNT: 2;
  TAG_COUNT: 2;
  ID_COUNT: 2;
  ADDRESS_COUNT: 2;
  READ_DEPTH: 2;
  WRITE_DEPTH: 3;
  FORWARD_DEPTH: 4;
  ENTRY_COUNT: 5;

  -- a chained write also waits for every queued read to its address
  CHAIN_LOADS_WAR: true;

type
  port_t: scalarset(PORT_COUNT);
  tag_t: scalarset(TAG_COUNT);
  id_t: 0..ID_COUNT - 1;
  address_t: scalarset(ADDRESS_COUNT);
  byte_t: 0..1;
  value_t: 0..1;
  mask_code_t: 1..3;
  data_code_t: 0..3;
  mask_t: array[byte_t] of boolean;
  bytes_t: array[byte_t] of value_t;
  read_index_t: scalarset(READ_DEPTH);
  write_index_t: scalarset(WRITE_DEPTH);
  forward_index_t: scalarset(FORWARD_DEPTH);
  age_t: 0..ENTRY_COUNT - 1;
  tag_rank_t: 0..TAG_COUNT - 1;
  pin_t: 0..FORWARD_DEPTH;

  read_entry_t: record
    valid: boolean;
    address: address_t;
    need: mask_t;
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
    pins: pin_t;
    age: age_t;
  end;

  forward_t: record
    valid: boolean;
    source: write_index_t;
    port: port_t;
    tag: tag_t;
  end;

  port_tag_t: record
    valid: boolean;
    id: id_t;
    chained: boolean;
    predecessor: tag_t;
    need: mask_t;
    expect: bytes_t;
    filled: boolean;
    rank: tag_rank_t;
  end;

var
  read_queue: array[read_index_t] of read_entry_t;
  write_queue: array[write_index_t] of write_entry_t;
  forwards: array[forward_index_t] of forward_t;
  tags: array[port_t] of array[tag_t] of port_tag_t;
  device: array[address_t] of bytes_t;
  reference: array[address_t] of bytes_t;

-- helpers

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

function entry_count(): age_t;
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

function write_eligible(w: write_index_t): boolean;
begin
  return write_queue[w].valid
       & !write_queue[w].chained
       & write_queue[w].pins = 0
       & forall r: read_index_t do !write_queue[w].war[r] end;
end;

-- queued writes completed in age order over the device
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

function pending_forwards(w: write_index_t): pin_t;
var count: pin_t;
begin
  count := 0;
  for f: forward_index_t do
    if forwards[f].valid & forwards[f].source = w then count := count + 1; endif;
  end;
  return count;
end;

-- return line fill and its check against the reference
procedure fill(p: port_t; t: tag_t; data: bytes_t);
begin
  assert tags[p][t].valid "data for a port tag that is not outstanding";
  assert !tags[p][t].filled "second data for one port tag";
  for b: byte_t do
    if tags[p][t].need[b] then
      assert data[b] = tags[p][t].expect[b] "read returned stale or foreign bytes";
    endif;
  end;
  tags[p][t].filled := true;
end;

-- port issues a read piece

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

  -- port tag with its same-ID predecessor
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
  tags[p][t].need := need;
  tags[p][t].expect := reference[a];
  tags[p][t].filled := false;
  tags[p][t].rank := rank;

  -- hazard search
  if has_latest(a) then
    w := latest_of(a);
    if covers(write_queue[w].mask, need) then
      write_queue[w].pins := write_queue[w].pins + 1;
      found := false;
      for f: forward_index_t do
        if !found & !forwards[f].valid then
          forwards[f].valid := true;
          forwards[f].source := w;
          forwards[f].port := p;
          forwards[f].tag := t;
          found := true;
        endif;
      end;
      assert found "forward list full";
      return;
    endif;
  endif;

  found := false;
  for q: read_index_t do
    if !found & !read_queue[q].valid then r := q; found := true; endif;
  end;
  read_queue[r].valid := true;
  read_queue[r].address := a;
  read_queue[r].need := need;
  read_queue[r].port := p;
  read_queue[r].tag := t;
  read_queue[r].age := entry_count() - 1;
  read_queue[r].held := has_latest(a);
  if read_queue[r].held then
    read_queue[r].hold_on := latest_of(a);
  endif;
end;
end;

-- port issues a write piece

ruleset a: address_t; m: mask_code_t; d: data_code_t do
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
  data[0] := d % 2;
  data[1] := d / 2;
  for b: byte_t do
    if !mask[b] then data[b] := 0; endif;
  end;

  -- reference memory takes the write at insertion
  for b: byte_t do
    if mask[b] then reference[a][b] := data[b]; endif;
  end;

  chained := has_latest(a);
  if chained then
    latest := latest_of(a);
    if is_full(mask) & write_queue[latest].pins = 0 & !read_matches(a) then
      write_queue[latest].mask := mask;
      write_queue[latest].data := data;
      return;
    endif;
    write_queue[latest].latest := false;
  endif;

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
  write_queue[w].pins := 0;
  write_queue[w].age := entry_count() - 1;
  for r: read_index_t do
    write_queue[w].war[r] := read_queue[r].valid
                           & read_queue[r].address = a
                           & (CHAIN_LOADS_WAR | !chained);
  end;
end;
end;

-- scheduler grants a read

ruleset r: read_index_t do
rule "read command"
  read_queue[r].valid & !read_queue[r].held
==>
var
  a: address_t;
begin
  a := read_queue[r].address;
  assert !exists w: write_index_t do
    write_queue[w].valid & write_queue[w].address = a & write_queue[w].age < read_queue[r].age
  end "read passes an older write to its address";

  for w: write_index_t do
    if write_queue[w].valid then
      write_queue[w].war[r] := false;
    endif;
  end;
  fill(read_queue[r].port, read_queue[r].tag, device[a]);
  free_read(r);
end;
end;

-- scheduler grants a write

ruleset w: write_index_t do
rule "write command"
  write_eligible(w)
==>
var
  a: address_t;
begin
  a := write_queue[w].address;
  assert !exists v: write_index_t do
    write_queue[v].valid & v != w & write_queue[v].address = a & write_queue[v].age < write_queue[w].age
  end "write passes an older write to its address";
  assert !exists r: read_index_t do
    read_queue[r].valid & read_queue[r].address = a & read_queue[r].age < write_queue[w].age
  end "write passes an older read to its address";

  for b: byte_t do
    if write_queue[w].mask[b] then device[a][b] := write_queue[w].data[b]; endif;
  end;

  -- release held reads and successors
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
  free_write(w);
end;
end;

-- forward engine copies a write slot into a return line

ruleset f: forward_index_t do
rule "forward copy"
  forwards[f].valid
==>
var
  w: write_index_t;
begin
  w := forwards[f].source;
  assert write_queue[w].valid & write_queue[w].pins > 0 "forward from a write that is not pinned";
  fill(forwards[f].port, forwards[f].tag, write_queue[w].data);
  write_queue[w].pins := write_queue[w].pins - 1;
  undefine forwards[f];
  forwards[f].valid := false;
end;
end;

-- R sequencer reads a filled tag out

ruleset p: port_t; t: tag_t do
rule "read data out"
  tags[p][t].valid & tags[p][t].filled & !tags[p][t].chained
==>
var
  rank: tag_rank_t;
begin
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
  for f: forward_index_t do
    undefine forwards[f];
    forwards[f].valid := false;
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
  forall a: address_t do
    forall w: write_index_t do
      (write_queue[w].valid & write_queue[w].address = a)
      -> (write_queue[w].latest
          = !exists v: write_index_t do
               write_queue[v].valid & write_queue[v].address = a & write_queue[v].age > write_queue[w].age
             end)
    end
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

invariant "ages are a permutation"
  forall r: read_index_t do
    read_queue[r].valid ->
      (read_queue[r].age < entry_count()
       & (forall q: read_index_t do (q != r & read_queue[q].valid) -> read_queue[q].age != read_queue[r].age end)
       & (forall w: write_index_t do write_queue[w].valid -> write_queue[w].age != read_queue[r].age end))
  end
  & forall w: write_index_t do
    write_queue[w].valid ->
      (write_queue[w].age < entry_count()
       & (forall v: write_index_t do (v != w & write_queue[v].valid) -> write_queue[v].age != write_queue[w].age end))
  end;

invariant "pins count pending forwards"
  forall w: write_index_t do
    write_queue[w].valid -> write_queue[w].pins = pending_forwards(w)
  end
  & forall f: forward_index_t do
    forwards[f].valid -> write_queue[forwards[f].source].valid
  end;

liveness "everything drains"
  (forall r: read_index_t do !read_queue[r].valid end)
  & (forall w: write_index_t do !write_queue[w].valid end)
  & (forall f: forward_index_t do !forwards[f].valid end)
  & (forall p: port_t do forall t: tag_t do !tags[p][t].valid end end);
