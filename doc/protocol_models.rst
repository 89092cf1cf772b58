Protocol models
===============

The ordering rules of the transaction queues and hazard tracker, and the
scheduler's mode, urgency and row rules, are checked by two Murphi models.
Both are run with Rumur (v2025.02.02) by ``model/run.sh``, which generates
each verifier with two threads, compiles it with ``cc -O2 -mcx16`` and
fails on any error or on a run longer than 300 s. Both models work at the
smallest size at which requests collide, one channel with a 64-byte
address reduced to a two-byte piece, so every read and write meets every
other. The pipeline model adds a second address in another row of the same
bank, so that rows conflict. Idle fields are undefined so that equal queue
contents give equal states.

Message model
-------------

``msg.m`` treats every step as one atomic message and lets them happen in
any order. Two ports send read pieces (byte-need mask, AXI ID) and write
pieces (byte mask, data) to the channel. Insertion applies the table of
the hazard tracker in one step: a new write is marked latest and loads its
WAR vector, a full-mask write merges into the latest entry under the
stated conditions, any other write is chained behind the latest (WAW), a
read with no queued write enters clean, a read covered by the latest write
pins it and is forwarded, and any other read is held on the latest write.
Read commands, write commands and forward copies then fire in any order
that the eligibility rules allow, so every scheduler policy that obeys
them is covered. Each port tag records the youngest outstanding tag of the
same ID, and the R sequencer reads a tag out only when it is filled and
that predecessor has gone.

The model checks the following:

* Every byte a read needs equals the reference memory at the read's
  insertion, whether it comes from the device or from a forward copy. The
  reference is the in-order specification machine, updated when a piece
  enters the queue.
* The device memory with every queued write applied in age order equals
  the reference (the flushing check).
* No command passes an older write to its address, and no write passes an
  older read to its address.
* Each address has exactly one latest write, the youngest.
* Every dependency (WAW predecessor, WAR read, write named by a held read)
  points at an older queued entry.
* Read data leaves a port in AR order within each ID.
* A message that the receiver does not expect is an error. These are data
  for a tag that is not outstanding or already filled, and a forward copy
  from a write that has left the queue.
* Some command or forward copy can fire in every state that holds work.
  Each of them removes work and none adds any, so this invariant shows
  that the queues drain from every reachable state once the ports stop
  sending. It is the deadlock check.

Pipeline model
--------------

``sched.m`` advances one controller cycle per step and holds every
register between the stages. Insertion stage 1 compares the piece with
the registered queue (latest unissued write to its address, queued reads
to its address). Insertion stage 2 decides from those results, from the
outcome of the piece one cycle ahead (the bypass) and from the registered
queue state, then writes the queue and the reference. Scheduler stage 1
registers the ready vectors (eligible and a hit on the open row) from the
queue state of the cycle. Stage 2 masks the entry picked in the previous
cycle and every CAS after a PRE, picks from the queue of the current mode
and applies the command. A read grant frees the entry, clears its WAR
bits and reads the device. A write grant marks the entry issued, releases
its held reads and its WAW successor, and in the next cycle the data slot
is fetched, the device is written and the entry is freed. The forward
engine copies pending forwards in order, in a cycle in which no write
data fetch uses the buffer read port.

Insertion follows the rule of the microarchitecture's queues and hazards
section as it stands. Stage 2 sees the picks of earlier cycles in the
registered state, so a write picked in the previous cycle is gone and a
read picked then is in no WAR vector. It does not see the picks of its
own cycle. A pin or merge blocks that cycle's pick of its write, so the
write stays queued. Any other dependency of the new entry on an entry
picked in the same cycle (a WAR bit, a WAW predecessor or a hold) is
written and then cleared in the next cycle from the registered pick, and
the new entry is not ready until then. A read slot freed by a pick is not
handed out in the same cycle. A write that is aged, or on which a queued
read is held, takes no new pin or merge, so a covered read enters held
and a full write is chained behind it.

The microarchitecture now decides the block of a pin or merge target in
insertion stage 1 and registers it, and the model has this rule under the
constant ``STAGE1_BLOCK``. Stage 1 blocks for the next cycle the write
that its piece could pin or merge into: the slot that stage 2 writes in
the same cycle when that piece is a write to the same address, and
otherwise the latest matching write, unless it is aged or held on. The
block applies to a full write, and to a read whose bytes the write covers.
A blocked write is not picked in that cycle, and stage 2 pins or merges
only into a write that stage 1 blocked, and otherwise enters a held read
or a chained write. With the constant set, the model also asserts that no
pin or merge meets a pick of the same write in its cycle. Both settings
below are run with and without the constant.

The bank has two rows, one per address. An ACT from a queue is made for
one entry and its row is kept until a CAS uses it. The scheduler follows
these forward-progress rules:

* The oldest urgent entry by arrival order over both queues holds its mode
  until it issues. Its row command goes ahead of any CAS, and only it may
  close a kept row or a row with pending hits (the urgent PRE).
* Urgent entries rank first in the CAS pick. In write mode a write with a
  held read ranks next. Ties go to the oldest.
* A row is opened only for an eligible entry of the queue of the next
  mode (the current mode unless a change was decided in this cycle), or for
  the oldest urgent entry. The ACT and the conflict PRE serve the oldest
  such entry.
* A conflict PRE needs a row that is not kept and no eligible entry of the
  next mode's queue that hits it. The page policy may close a row that is
  not kept and that no eligible entry of either queue hits, in any cycle.
* The fast-path ACT is issued for the arriving read in read mode when the
  bank is closed, no unissued write is queued and no other row command is
  due.
* Read mode changes to write mode at once when no read is eligible and
  writes wait, at the high watermark, or for an oldest urgent write once
  read mode has issued one CAS or run for ``ROW_CYCLE`` cycles. Write mode
  changes back at once when no write is eligible, for an oldest urgent
  read under the same condition, or after the minimum batch at the low
  watermark. An entry whose bank holds a row kept for the other queue, on
  a row other than its own, is not eligible in these decisions.
* A mode entered while the oldest urgent entry is in its queue cannot be
  ended by the other queue's oldest urgent entry before it has issued the
  minimum batch, while an urgent entry of its own queue is eligible.

The microarchitecture's scheduler section also keeps a fresh row of the
current mode against an urgent miss and delays a mode change while fresh
rows wait for their CAS. The model has neither rule. Timing is abstracted
as two free choices per cycle, one for the CAS and one for the row
command, which covers any timing set.

The model checks the same data, flushing, ordering and dependency
properties as the message model, per address, and also:

* A pinned write is never picked, and a write data fetch finds an issued
  entry.
* Every CAS hits the open row, and an ACT goes only to a closed bank and
  only for an entry whose CAS can follow.
* A row opened by an ACT is closed before a CAS has used it only by the
  oldest urgent entry's PRE. The check keeps its own record of ACT and CAS
  commands, apart from the scheduler's kept bit. The model has no
  maintenance commands. With the kept test removed from the conflict PRE,
  the rows run fails this check.
* Every dependency of an aged entry is aged. Together with the rule that
  dependencies point at older entries, this shows that urgency never has
  to pass to a younger entry.
* The oldest urgent entry issues within ``PROGRESS_BOUND`` cycles, counted
  over the cycles in which timing allows both a CAS and a row command and
  in which a pending forward copy goes ahead. This is the livelock check.
  Ageing can always go on until every queued entry is urgent, so it also
  shows that every entry issues.
* From every reachable state, a state with empty queues, empty insertion
  stages and no pending forward can be reached (a Rumur liveness
  property). This is the deadlock check of the data run.

The bound is derived from the stated bound of the oldest urgent entry,
with no PHY hold and no refresh. The other mode serves up to the minimum
batch (2), and each of its CAS commands may need a PRE, an ACT, the cycle
in which stage 1 registers the hit, and the CAS (8 cycles). This covers
the row cycle of a mode that issues no CAS (``ROW_CYCLE`` is 2). The mode
change takes 1 cycle. Two forward copies may be pending on the oldest
urgent write, each behind a write data fetch (4 cycles). Its own row
takes a PRE, an ACT, the registered hit and the CAS (4 cycles). The sum is
17 (``PROGRESS_BOUND``). The rows run also fails with the bound set to 3,
4 or 5 and passes with 6, so the longest counted wait at this size is
well inside the derived bound, and the check can fail.

A cycle in which the buffer ports are taken from a pending forward copy
does not count, because the model lets the return buffer's read data
take the port in any cycle, without the limit of every other cycle that
bounds the forward wait in the design. Counted, such cycles let younger
writes, issued while the pinned oldest urgent write waits, place their
data fetches in every cycle that the read data leaves free, which only
the unbounded port model allows.

Runs
~~~~

The model as written does not finish within the time limit, so
``run.sh`` checks it in two settings, each set by constants:

* Data (``sched_data``): one row, both queues of two entries, all pieces,
  minimum batch 1, no page policy, row commands never held back by
  timing, and the drain property instead of the bound. It checks data,
  flushing, order, ownership, dependencies and deadlock with the
  insertion rule above and the mode and urgency rules.
* Rows (``sched_rows``): two rows, a read queue of one entry, full pieces
  only, one write value per address, minimum batch 2, page policy and
  row timing free, and the bound instead of the drain property. It checks
  the kept rows, the mode rules and the bound, with the data, order and
  ownership checks still on.

Sizes and results
-----------------

Times are wall-clock, on a shared eight-core machine under heavy load
from other jobs, and vary by a factor of two or more from run to run.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - states
     - time
   * - ``msg``
     - 2 ports, 2 read tags and 2 IDs per port, 1 address of 2 bytes,
       read queue 2, write queue 2
     - 1,888,140
     - 72 s
   * - ``sched_data``
     - 1 address of 2 bytes, read queue 2, write queue 2, 2 return lines,
       high watermark 2, low watermark 0, minimum batch 1
     - 442,855
     - 264 s
   * - ``sched_rows``
     - 2 addresses in 2 rows of one bank, full pieces, read queue 1, write
       queue 2, 2 return lines, high watermark 2, low watermark 0, minimum
       batch 2, row cycle 2, bound 17
     - 252,957
     - 59 s
   * - ``sched_data_block``
     - as ``sched_data``, with the insertion stage 1 block
     - 454,131
     - 259 s
   * - ``sched_rows_block``
     - as ``sched_rows``, with the insertion stage 1 block
     - 258,758
     - 59 s

Every fixed run passes. The counterexample runs reach their errors within
about 250,000 states and 60 s, and their state counts vary from run to run
because the two threads race. The data run takes most of the time limit
on a loaded machine. ``run.sh`` also rebuilds each model with the
constant of one fix set false and requires the recorded counterexample to
be reached again, so that the checks behind each counterexample cannot
silently stop firing.

Runs at a write queue of 3 exceed the time limit. With the earlier
pipeline model (one address, no rows), the message model had explored
8.7 million states without an error when it was stopped at 290 s, and the
pipeline model (high watermark 3) explored all of its 1,344,790 reachable
states in about 195 s on four cores with every safety check passing, but
its liveness proof did not finish in 290 s. The full pipeline model (all
pieces, both rows, both queues of two entries, page policy and bound) had
explored more than 1.2 million states, with more than 360,000 still
queued, when it was stopped at 360 s. None of these runs is part of
``run.sh``.

To show that the checks can fail, single rules were removed from the
earlier pipeline model and from the message model in separate runs, and
each of the following was caught by one of the checks above. These runs
were not repeated on the current pipeline model.

* dropping the gone rule for the previous cycle's pick
* keeping the WAR bits of reads granted in the window
* holding a read on a write picked in the same cycle (the earlier rule)
* letting a pin leave the same cycle's pick in place
* leaving the bypassed read out of a new write's WAR vector
* merging while a read to the address is queued
* merging into a pinned write
* issuing a pinned write (message model)
* entering every read clean instead of holding it
* reading a port tag out before its predecessor
* a write mode that ends only at the low watermark after its batch (with
  the mode rules as first written, as a deadlock)

Counterexamples and fixes
-------------------------

Chained write without WAR bits
  The insertion table gives the WAR vector only to the first write to an
  address, so a chained write was modelled with an empty vector. The
  message model found this sequence: write W1 to byte 0, read R of byte 1
  held on W1, write W2 to byte 0 chained behind W1, W1 issues and releases
  R, and W2 then issues ahead of R. With the order check removed, the same
  model shows the corruption: W1 to byte 1, R of byte 0 held on W1, W2 of
  value 1 to byte 0, W1 and W2 issue, and R returns 1 where the reference
  holds 0. The pipeline model reaches it with W1, R and W2 granted in
  consecutive cycles, where R reaches W2 only through the bypass, and W2
  picked two cycles after W1. Fix: every new write that does not merge,
  chained or not, loads its WAR vector with every queued read to its
  address, held reads included, and with the read that insertion stage 2
  wrote in the previous cycle, less the reads granted in the previous
  cycle (``CHAIN_LOADS_WAR``).

Pin against a stale ready vector
  The rule as first written cancels only the same cycle's pick of a
  pinned write, but scheduler stage 1 registers its ready vector from the
  state before the pin is written, and stage 2 uses it one cycle later.
  In the earlier pipeline
  model: write W to byte 0 is granted in cycle 1 and read R of byte 0 in
  cycle 2. In cycle 4, R's insertion stage 2 finds W through the bypass
  and pins it, while scheduler stage 1 registers W as ready and write mode
  is entered because no read is eligible. In cycle 5 stage 2 picks W while
  its forward copy is still waiting for the buffer port. The data fetch in
  cycle 6 frees the slot, and the copy then reads a freed slot that a new
  write can own, which is the failure of the first design review finding
  by another path. Fix: a write pinned in a cycle is also cleared from the
  ready vector registered in that cycle, so neither that cycle's pick nor
  the next one can take it (``PIN_MASKS_NEXT_PICK``). A merge needs no such
  mask, because a write picked after its merge carries the merged data.

Urgent held read ends write mode
  The second review expected a livelock: an urgent read H held on an
  urgent write W ends write mode at once, so W never issues. The earlier
  pipeline model reached the toggling state but not the livelock, because
  each toggle gave W one write-mode cycle. The rule was then changed so
  that a mode entered for an urgent entry is kept until that entry's CAS,
  and the later forward-progress rules replace it: the oldest urgent entry
  holds its mode until it issues. The current model checks these rules
  with the bound, and the constant of the earlier fix is gone.

Urgent batch against the oldest urgent entry's row
  A mode started by the oldest urgent entry serves its own queue's urgent
  entries up to the minimum batch before the other queue's oldest urgent
  entry can end it, and only the oldest urgent entry may close a row that
  has a pending hit. Together they can stop the channel. In the model,
  with a minimum batch of 2: urgent write W1 to row 0 starts write mode
  and its ACT opens row 0. Read R of row 0 arrives and is held on W1,
  because W1 is aged and takes no pin. Write W2 to row 1 arrives. W1
  issues, the first write of the batch, and R and W2 reach the age cap.
  R is now the oldest urgent entry and hits row 0, but it cannot end write
  mode, because the batch is not complete and W2 is an eligible urgent
  write. W2 needs row 0 closed, which only R may do, and R hits the row.
  Nothing issues again. Fix: the minimum batch holds the mode against the
  other queue's oldest urgent entry only while an urgent entry of its own
  queue is eligible and needs no PRE (its row is open or its bank is
  closed). W2 then does not hold write mode, read mode is entered and R
  issues (``BATCH_WITHOUT_PRE``).

Rules for the RTL
-----------------

The queue and scheduler RTL must follow these rules, which the fixed
models assume:

* A write that does not merge loads its WAR vector with every queued read
  to its address (clean or held), plus the read written by insertion
  stage 2 in the previous cycle, less the reads granted in the previous
  cycle.
* A forward pin decided in a cycle blocks that cycle's pick of the write
  and clears the write from the ready vector registered in the same cycle.
* A merge decided in a cycle blocks that cycle's pick of its target.
* A write picked in the previous cycle is gone for insertion stage 2: a
  covered or held read enters clean, and a write neither merges into it
  nor chains behind it.
* Insertion stage 2 does not see the picks of its own cycle. A WAR bit, a
  WAW predecessor or a hold that names an entry picked in the same cycle
  is cleared in the next cycle from the registered pick, and the new
  entry is not ready before then.
* A read slot freed by a pick is not given to a new read in the same
  cycle, and a write slot is freed only at the data fetch in the next
  cycle.
* An issued write does not match the insertion compare, keeps its entry
  and slot until the data fetch in the next cycle, and only then is freed.
* A merge requires a full mask, a latest write with no pending forward,
  not picked in the previous cycle, not aged and not held on, and no
  queued read to the address, the bypassed read included.
* A read covered by an aged or held-on write enters held on it.
* With the insertion stage 1 block, a write blocked by stage 1 is not
  picked in the next cycle, and stage 2 pins or merges only into a blocked
  write.
* A write with a pending forward copy is never picked.
* When a port tag is read out, the predecessor link of the tag that names
  it is cleared, so that a reused tag index is never taken as a
  predecessor.
* A mode started by the oldest urgent entry holds against the other
  queue's oldest urgent entry, up to the minimum batch, only while each
  CAS of the batch follows the previous one within tRC. The model's own
  rule (only for urgent entries that are eligible and need no PRE) is
  stricter. Both end the batch of the case above, because W2 needs a PRE
  and an ACT and cannot issue within tRC.

Modelling decisions
-------------------

* The message model has one address of two bytes. A second address adds
  only compares that miss, which the SymbiYosys proof at 3 address bits
  covers. The pipeline model's second address is there for its row, and
  its pieces are full reads and full writes of one value.
* Write data is one bit per write, copied to every byte of its mask. The
  checker chooses the bit freely, so any two writes that a wrong rule could
  confuse carry different data in some run, and the design never moves
  bytes between lanes.
* The message model uses all three byte masks for reads and writes. The
  pipeline model uses the low byte and the full piece, which still covers
  forward, hold and merge, and keeps the cycle step small.
* The device is written in command order: a read command reads it when it
  is granted, and a write command writes it at the data fetch in the next
  cycle, ahead of any read granted in that cycle.
* The arbiter grants a read only with a free read queue entry and a free
  return line, counting queued reads, pending forwards and reads in the
  insertion stages, and a write only with a free write entry, counting
  writes in the insertion stages. In the message model a read needs a free
  read queue entry even when it is then forwarded. These are the only
  stalls.
* One bank takes at most one command per cycle, so the second command
  slot is not modelled. The oldest urgent entry's row command goes ahead
  of a CAS, and any other CAS goes ahead of a row command. Row commands
  are decided from the bank state at the start of the cycle.
* The forward engine may be blocked in any cycle, standing for read data
  that uses the return buffer write port.
* The age cap is reached by entries in age order, so the model lets the
  next oldest entry become urgent in any cycle. Urgency is computed from
  the registered state of the cycle in which it is used. The urgent
  entries are then exactly the aged ones, and the oldest urgent entry is
  the oldest waiting entry once any entry is aged.
* Read data is consumed with RREADY always high. A stalled RREADY only
  delays new reads, which the ports in the model may withhold anyway.
* B responses are not modelled, because they follow insertion in AW order.

Where the rules leave a choice, the model takes the following:

* The hits that bar a conflict PRE are those of eligible entries of the
  next mode's queue and of the oldest urgent entry. Hits of the other
  queue do not keep a row open for a mode that cannot serve them.
* An entry whose row is the kept row of the other queue counts as
  eligible when a mode decides whether to end, because its CAS can use
  that row.
* The oldest urgent entry holds its mode even while it is not eligible,
  which happens only while its forward copies are pending.
* A watermark change to the other mode is allowed while the other queue's
  oldest urgent entry waits for the current mode's first CAS, because it
  moves toward that entry.
* The minimum batch of a mode started by the oldest urgent entry counts
  every CAS of the mode, and the mode counts as started by it when it
  begins while the oldest urgent entry is in its queue.
* "No queued write targets the bank" for the fast path means no unissued
  write entry in the queue. Writes in the insertion stages are not
  counted.
* A held read makes its write urgent once the read is urgent for any
  reason. In the model this is the same as urgent by age.

What the models leave out
-------------------------

The models do not cover more than one channel, more than one bank (so
bank-group spacing and the second command slot), write queues deeper than
two, refresh and other maintenance commands, PHY holds, operating-point
switches, errors, reset, and the read return buffer quota per port. The
pipeline model does not check the rows and the bound together with partial
pieces, a read queue of two and minimum batch 1, which the data run has
without the bound, and the data run does not let timing hold back row
commands. The wait of a forward copy for the buffer port is not bounded by
the model. The message model has no urgency, so the refusal of pins and
merges into aged or held-on writes is checked only in the pipeline model. The bound is checked in model cycles, not against the age cap
or tRC of a timing set.

Tests from the models
---------------------

Each counterexample is also a directed test:

* A partial write W1, a read that needs a byte W1 does not write (held on
  W1), and a write W2 to a needed byte, granted in consecutive cycles and
  also spaced apart. The read data is compared with the reference.
* A write followed in the next cycle by a read that it covers, with write
  mode entered at once and the forward copy delayed by write data fetches.
  The write command must follow the forward copy and the read data must be
  the write's.
* An urgent read held on an urgent eligible write, with reads to another
  bank issuing. The write must issue within the age cap, and write mode
  must not be left before its CAS.
* A scheduler unit case with a minimum batch of 2: an aged write W1 to
  bank 0 row 0 starts write mode, a read of W1's address arrives and is
  held, a write W2 to bank 0 row 1 arrives, W1 issues, and the read and W2
  then reach the age cap. The read must issue within the stated bound,
  and bank 0 must not be left open on row 0 with nothing issued.
  The scheduler cases ``dr16_batch_against_oldest_read`` and
  ``dr16_batch_against_oldest_read_deep`` (minimum batch 8, urgent writes
  to rows 1, 2 and 3) run it and pass, because the RTL stops holding write
  mode for the batch once no WR has followed the previous one within tRC,
  a limit that the model does not have, so the read issues 31 cycles after
  it becomes the oldest urgent entry.
