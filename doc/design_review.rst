Design review
=============

The microarchitecture was reviewed before design work by reviewers who had no part in it and who were given only the requirements and the plan. They worked concrete cases through the plan and reported only faults they could show with a failing case. A second review of the plan reported six more cases. Every finding below was fixed in the plan or in the design, and each names the test or run that covers it. Tests named ``test_*`` are top-level tests in ``dv/tests``, run by ``make test``. The Murphi models are run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 32 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A read to A is in insertion stage 1 and finds write W to A as its forward source while the scheduler picks W in the same cycle. Next cycle the read pins W, but W's slot has been read out and freed, a new write to B takes the slot and the forward returns B's bytes. Variants: a WAR bit for a read issued in that window never clears, and a hold on a write issued in that window never releases.
     - data corruption, hang
     - Insertion stage 2 sees the picks of the previous cycle in the queue state, so a write picked then is gone and the read enters clean. A pin or merge blocks the same cycle's pick of that write. Any other dependency of a new entry on a read or write picked in the same cycle (WAR bit, WAW predecessor or hold) is cleared one cycle later from the registered pick, and a slot freed by a pick is not handed out in the next cycle. The plan let stage 2 take the picks of its own cycle. That path missed 480 MHz, and the one-cycle clear replaced it.
     - ``test_dr1_window``, the queue unit test, the queue proof (``make formal``), the scheduler-pipeline Murphi model (of the plan's rule)
   * - DR2
     - Two full-mask writes to A. The second copies its data at the grant into a fresh slot, but the merge decided two stages later keeps the first entry, whose slot holds the old data, so a later read returns the first write's data. A copy in the grant cycle also misses the clock.
     - data corruption, timing
     - The grant is registered. The port presents the granted line in the next cycle, the write data buffer holds it in its own insertion register, and stage 2 writes it into the slot of the new entry or of the merge target.
     - ``test_dr2_overwrite``, ``make synth``
   * - DR3
     - Read R0 to A waits on tRCD. Partial write W to A gets a WAR bit for R0. Read R1 to A is held on W, so W is urgent. Write mode starts, W cannot issue and the batch never ends.
     - hang
     - Urgency passes from a write to the reads of its WAR vector and to its WAW predecessor. Only an eligible urgent write starts write mode. Write mode ends at once when no write is eligible, and the batch counts writes issued.
     - ``test_dr3_urgent_chain``, the scheduler-pipeline Murphi model
   * - DR4
     - With read interleaving off, burst B1 fills a channel's return-buffer quota and burst B2 starts returning from another channel. B2's second piece never gets a line, because B1's lines leave only behind B2.
     - hang
     - With interleaving off the port returns whole bursts in AR order.
     - ``test_dr4_interleave_quota``
   * - DR5
     - ACT to bank 3 in cycle t. Stage one still shows bank 7 ready, so an ACT to bank 7 follows in t+1 against a tRRD of 3. A refresh PRE and a RD hit to the same bank can also meet in one cycle at the postpone limit.
     - timing violation
     - Stage two masks the ready vectors with the commands of the previous cycle, and a maintenance command removes its bank from the same cycle's CAS and ACT candidates.
     - device-model timing checks in every top-level test, ``test_dr5_refresh_meets_hits``
   * - DR6
     - A write accepted in the first cycle after reset is mapped with the reset address map. Software then changes the map, and a read of the same address goes to another channel and returns stale data.
     - data corruption
     - The controller starts in the configuration state with the AXI ready signals low. Static settings can be written only there.
     - ``test_dr6_first_cycle``, ``test_static_registers``
   * - DR7
     - Refresh debt is at the postpone limit when a PHY update or a frequency lock holds the command bus for longer than a refresh interval, so a bank misses its window.
     - device-state violation
     - The postpone limit leaves headroom below the device window for the longest PHY hold, and a refresh due at the limit issues before a grant or a handshake.
     - ``test_update_at_refresh_limit``, ``test_switch_full_queues``
   * - DR8
     - The channel is in power-down and a read arrives. The fast path issues an ACT before the power-down exit. The same happens in self-refresh and during an update grant.
     - device-state violation
     - Every ACT source uses the ACT-ready vector, which includes the power state, its exit spacing, a running sequence and a granted update.
     - ``test_power_wake``
   * - DR9
     - Sequential reads on one port. The next tag is read out only after the last beat of the previous one, so R runs at 50%.
     - target miss
     - A tag is eligible once its predecessor is in the piece register, and the next line is fetched during the current piece's beats.
     - ``test_target_sequential``
   * - DR10
     - Uniform random traffic needs PRE, ACT and CAS for every piece. With one row command per cycle and cancelled stale picks, ACTs fall below one every tRRD and the bus cannot reach 65%.
     - target miss
     - Stale picks are masked rather than cancelled, and a slot without a CAS carries a second row command.
     - ``test_target_random``
   * - DR11
     - An idle read arrives while a pull-in refresh is pending elsewhere in the channel. A channel-wide idle test fails and the read takes the normal path.
     - target miss
     - The fast-path ACT is decided per bank and takes the row slot ahead of a refresh below the postpone limit.
     - ``test_target_idle_latency``
   * - DR12
     - A switch with full queues and debt at its limit pays the refreshes after the drain, so with a long PHY lock the overhead exceeds 150 cycles.
     - target miss
     - Refresh goes on between the CAS commands of the drain, and no refresh is added after the last one. The headroom of DR7 covers the lock.
     - ``test_switch_full_queues``
   * - R1
     - Partial write W1 to A is queued. Read R needs all of A, so it is held on W1. Partial write W2 to A follows and is chained behind W1 with no WAR bit for R. When W1 issues, W2 can issue before R, which then returns W2's bytes.
     - data corruption
     - Every new write entry, chained or not, loads its WAR vector with all queued reads to its address, held reads and a read in the other insertion stage included.
     - ``test_review_chained_write``, the queue unit test, the message-level Murphi model
   * - R2
     - Partial write W and read H held on it are both urgent after a long held switch, while another port streams row-hit reads. Write mode ends at once because H is urgent, H is not ready, a streaming RD restarts the read-to-write spacing, and W never issues.
     - hang
     - Only an eligible urgent read that is older than every eligible urgent write ends write mode, and a mode entered for an urgent entry is kept until that entry's CAS issues.
     - ``test_review_urgent_mode``, the scheduler-pipeline Murphi model
   * - R3
     - A channel enters self-refresh owing 64 per-bank refreshes and leaves it 100 cycles later. The debt is reset and one all-bank refresh replaces sixteen, so the average refresh rate falls below the required one while every bank still meets its deadline.
     - data loss in the device
     - Positive debt is kept through self-refresh and repaid after exit. The device model also checks the number of refreshes of every bank over long intervals.
     - ``test_review_sr_debt``
   * - R4
     - With a window of 144 intervals and a postpone limit of 128, a bank refreshed first in one round and last in the next waits 159 intervals.
     - data loss in the device
     - The refresh engine tracks the refresh age of every bank and forces a bank at its own deadline.
     - ``test_review_refresh_age``, the refresh unit test
   * - R5
     - In read mode, an older write opens its row in bank 3, and a read to another row of bank 3 cannot precharge because the write is a pending hit. The read waits for the age cap, and under random traffic writes capture bank after bank.
     - target miss
     - ACT candidates and the hits that bar PRE are taken per bank from the current mode's queue, and from the other queue only when the current one has no entry for that bank.
     - ``test_review_act_capture``, ``test_target_random``
   * - R6
     - A PHY update requested while the channel is in self-refresh with no traffic is never granted.
     - hang
     - A pending update or retraining request wakes the channel from self-refresh, and the exit time counts in the grant window.
     - ``test_review_update_in_sr``

Review of the forward-progress rules
------------------------------------

The scheduler's urgency and mode rules were changed after simulation showed livelocks in which a row was opened for one mode and closed by the other before its CAS. The new rules (the oldest urgent entry alone is served at any cost, rows are kept for their CAS, rows are opened only for entries whose CAS can follow, and a mode issues one CAS before it can be ended) were reviewed in the same way. The scheduler unit cases named below are in ``dv/unit/sched`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 32 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR13
     - A full write W to A is followed by a stream of reads of A from one port. Each read is forwarded from W and pins it before the last pin clears, so W never issues. Once W is the oldest urgent entry it holds write mode and no read on the channel issues. Two ports overwriting A on alternate cycles do the same through merges.
     - hang
     - An urgent or held-on write takes no new pin or merge. Later reads of A wait for W, and full writes chain behind it.
     - scheduler case ``dr13_urgent_write_under_pins``, queue case ``review_case_13``, ``test_progress_poll_written_line``, ``test_progress_alternating_overwrites``, ``urgent_bound_a`` in every test
   * - DR14
     - Write mode streams writes to bank A. A read wins arbitration and the fast path opens bank B. The writes move to another row of bank B, their PRE is barred because the row is kept for the read, and the read cannot issue in write mode, so the channel stalls until an entry ages.
     - performance
     - The fast path works only in read mode and only when no queued write targets the bank. An entry whose bank holds a row kept for the other queue does not count as eligible when a mode decides whether to end.
     - scheduler cases ``dr14_no_fast_path_in_write_mode`` and ``dr14_kept_row_of_other_queue_ends_mode``, ``kept_row_a`` in every test, ``test_progress_sweep``
   * - DR15
     - The oldest urgent read closes bank B by its urgent PRE, and a refresh below the postpone limit then prefers the closed bank B, twice at a round boundary. Separately, a long PHY hold at 4x derating leaves debt far above the limit, repaid by several REFAB after the hold. Both break a bound that allows one refresh.
     - starvation
     - The oldest urgent entry's miss counts as a pending hit when the refresh engine chooses a bank. The specification's bound counts the hold and every refresh that cannot wait.
     - scheduler case ``dr15_oldest_miss_counts_as_pending_hit``, ``test_progress_derated_hold``, ``urgent_bound_a`` in every test
   * - DR16
     - A hold longer than the age cap makes every queued entry urgent at once. The oldest urgent entry takes the mode in turn and ends the other mode after one CAS, so the modes alternate in arrival order with a turnaround for about every other piece.
     - performance, starvation
     - Ages do not advance while a sequence or PHY hold stops the command bus. A mode entered for the oldest urgent entry serves its own queue's urgent entries, up to the minimum batch, before the other queue's oldest urgent entry can end it.
     - scheduler cases ``dr16_urgent_backlog_in_batches``, ``dr16_batch_against_oldest_read`` and ``dr16_batch_against_oldest_read_deep``, ``test_progress_hold_resume``
   * - DR17
     - A narrow write to A, then a read of A while it is queued. The read is held and its write turns urgent at once, so read mode ends for one WR and write mode runs to the low watermark, about 20 idle cycles for each such read.
     - performance
     - A held read ranks its write first in write mode and makes it urgent only once the read is urgent by age.
     - scheduler case ``dr17_held_write_ranks_first``, the queue unit test, ``test_progress_partial_write_reads``
   * - DR18
     - Insertion stage 2 treated a write picked in its window as gone while a pin decided in the same cycle cancelled that pick. A read then entered clean, or a write unchained, and reached the device before the write's WR.
     - data corruption
     - Insertion stage 2 decides from registered state. A pin or merge blocks the same cycle's pick, and any other dependency on a same-cycle pick is cleared one cycle later.
     - the queue proof (``make formal``), ``test_dr1_window``, the scheduler-pipeline Murphi model

Review of the refresh fixes
---------------------------

The top-level debt check found the refresh debt above the postpone limit in three cases: a drained channel that waited at the switch join with its refresh engine quiet, a row kept for a read through a write mode that a refilling write queue kept going, and the repayment after a derated PHY hold. The fixes (refresh at the join, a kept change of mode, maintenance behind at most one refresh at the limit, the repayment rate after a hold, the per-bank constraint at high derating) were reviewed in the same way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 32 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR19
     - The debt is at the limit and an update hold raises it 4 credits above. The PHY then asks for retraining, the longest hold, while the excess is repaid at about one credit per 70 cycles. The grant comes after one refresh, so the second hold starts 2 credits above the limit and ends 18 above, past the headroom and the device window. A held switch followed by an update requested mid-switch does the same.
     - refresh window breach
     - No update or retraining grant and no frequency handshake while the debt is above the postpone limit. The stated grant window adds the repayment of the previous hold, and the headroom is sized at the highest derating in use.
     - ``test_dr19_update_retrain``, ``test_dr19_held_switch_update``, ``test_dr19_held_switch_short_window``, the assertions ``hold_below_limit_a`` and ``freq_req_below_limit_a``
   * - DR20
     - A read R0 is held behind write Wh. The change to write mode opens bank B for write W1. Wh issues, R0 becomes the oldest urgent entry and read mode returns, but R0's bank holds the row kept for W1, so R0 counts as not eligible and read mode ends at once, again and again, until W1 ages.
     - starvation
     - The oldest urgent entry always counts as eligible, and its rule takes precedence over the other forward-progress rules.
     - scheduler case ``dr20_oldest_read_behind_row_kept_for_write``, ``urgent_bound_a`` in every test
   * - DR21
     - A switch just after a self-refresh exit, with the channel in the all-bank fallback and empty queues. At the join it pulls in refreshes back to back, and when the join releases a REFAB still runs for tRFCab, which holds the precharge-all and the handshake of all four channels past the 150-cycle budget.
     - target miss (switch)
     - A channel at the join pulls in no refresh and issues only refreshes that fall due. The stated switch time includes at most one refresh in progress at the release.
     - ``test_dr21_switch_after_self_refresh``, ``test_switch_long_drain``, ``test_dr21_switch_after_self_refresh_release`` and ``test_dr21_switch_after_self_refresh_paydown``
   * - DR22
     - All-bank mode at the highest derating, and a PHY hold fills the headroom of 4 rounds. Each REFAB repays a round while part of a round accrues, so the repayment takes about 6 REFABs (810 cycles) against the 540 cycles that the oldest urgent entry's bound allowed for it.
     - starvation
     - The bound's refresh term counts the credits that accrue during the repayment.
     - ``test_progress_derated_hold``, ``urgent_bound_a`` with the repayment term in every test
   * - DR23
     - Read mode, the write high watermark is reached and an ACT opens a row for W1. The read queue still opens rows, the fast path too, and the batch of older row hits ends read mode before one such read's CAS. In write mode that row is kept for the other queue with no bound, and a refilling write queue keeps write mode going.
     - performance, starvation
     - Once an ACT has been issued for the next mode's queue, the current queue opens no more rows, and the mode ends once its own opened rows have had their CAS, at the latest after the minimum batch or tRC. A row that the mode before opened for the current queue holds the mode longer, and ranks first once the mode has run for tRC.
     - scheduler case ``dr23_refilling_write_queue_keeps_the_change``, ``test_switch_full_queues_after_hold``, ``test_kept_row_bound``, ``kept_cas_bound_a`` and ``cross_row_kept_a`` in every test

Review of the inline ECC plan
-----------------------------

The inline ECC plan (code and layout, data and check WRs with gathered check WRs, partial-word fills, the ECC cache with in-order fill and update, decode and errors) was reviewed in the same way before its specification was written. The specification (Interface specification, "Inline ECC") carries every fix below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 32 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR24
     - Read R of group G is in insertion stage 1 and hits cache line 5, which has no RD in flight. In the same cycle a check RD of group H takes line 5, and R enters with line 5 and is decoded against H's check bytes: a false SLVERR, or a wrong bit flipped under OKAY. In a stream, a second read of G in insertion while the first one's check RD issues misses both the tag compare and the broadcast, issues another check RD, and two lines hold G, of which a check WR may update only one.
     - data corruption
     - Insertion stage 2 takes the check RDs of the same and the previous cycle into account, as it does the picks. A hit on a reallocated line is dropped, a piece whose group was fetched in that window takes the new line, and a check RD whose group already holds a line uses it.
     - ``test_ecc_queue_thrash`` (back-to-back reads of a few groups under cache thrash), ``test_ecc_read_window`` and ``test_ecc_cache_thrash`` (the ECC command check fails a second check RD of a group that no replacement can have evicted), the read queue's ECC unit test (a read in insertion while a check RD of another group takes its line, and a second read of a group in each cycle of the window around the group's check RD), the cache's assertion that no two lines hold one group, and the channel's assertion that a queued read has its check bytes exactly when its group holds a line, and names that line
   * - DR25
     - Writes W0 and W1 of group G have issued their data WRs. A read of W1's piece in insertion stage 2 pins W1 for a forward while the check WR through W0 gathers W1. Both entries are freed, a new write takes W1's slot and the forward copies the wrong data. Had the read entered held on W1, or a write chained behind it, the dependency would never clear and the channel would hang.
     - data corruption, hang
     - The gather vector is the issue set. A pin or hold decided in the same cycle takes its write out of the gather, and insertion stage 2 and the clearing one cycle later use the registered gather vector. A write that is carried while earlier forwards still copy from it keeps its slot until the last copy ends.
     - queue cases ``dr25_reads_and_write_meet_check_wr`` and ``check_wr_carries_write_with_forward_in_flight`` (``dv/unit/txq``), ``gather_left_alone_a`` and ``count_matches_a`` in every test, ``test_ecc_gather_race`` (reads and writes to one group arriving while its check WR issues), ``test_ecc_left_out_again`` (writes left out by reads that pin them, each of which the ECC command check matches with a read in flight and requires in the next check WR of the group), ``test_ecc_left_out_carried`` (back-to-back reads of a piece through the check WRs of its group in 22 rounds, every left-out write carried by the next check WR and within B_E), and ``gather_exact_a`` in the bounded ECC queue check of ``make formal`` (depth 12)
   * - DR26
     - Word 3 of piece A has a double-bit error. The fill of partial write W finds it and the merge poisons word 3. A read of word 3 is forwarded from W without decode and gets corrupt bytes with OKAY. The fill of a second partial write is forwarded from W, and its merge encodes the corrupt word with valid check bytes.
     - silent data corruption
     - Each write entry keeps a poison bit per word, set by a fill that finds or receives a poisoned word and cleared only by a write of the whole word. A forward that copies a poisoned word gives the read SLVERR, and a fill that receives one poisons the word again.
     - ``test_ecc_poison_chain``, ``test_ecc_fill_errors`` for the poison pattern written by a fill, and the merge unit case of a poisoned word passed down a chain of partial writes and forwards (``merge_poison_chain``)
   * - DR27
     - The oldest urgent entry W has issued its data WR in group G. A younger ready write of G waits behind twenty urgent row hits elsewhere, and W's check WR waits for it, so W misses its bound while it holds write mode and every read stops.
     - starvation
     - A check WR does not wait for its group when one of the writes it carries is urgent, and the stated bound counts the extra CAS (``B_E``).
     - queue case ``dr27_urgent_check_wr_does_not_wait``, scheduler case ``dr27_urgent_check_wr_behind_urgent_hits``, ``urgent_bound_a`` with ECC on under random traffic, ``test_ecc_progress`` (every tracked write's check WR within B_E), ``test_ecc_urgent_check_wr`` (an urgent write's check WR ahead of a queued data WR of its group, seen at the ports), and ``test_ecc_oldest_urgent_line`` (the oldest urgent read keeps its cache line across a refresh of its bank and check RDs of 16 other groups, so it issues one check RD, which is what B_E counts)
   * - DR28
     - With ECC on, a CPU writes 4 bytes into a line that was never written. The fill reads random data and check bytes, finds an uncorrectable error and poisons the word, so the next read gets SLVERR. A device model that returns zeros for unwritten locations hides this, because zero data with zero check bytes is a codeword.
     - false errors
     - Initialization with ECC on zero-fills ``ECC_INIT.INIT_ROWS`` rows of every bank through the ordinary write path before the configuration state ends. The device model returns data that is not a codeword from locations never written.
     - every top-level test with ECC on runs after the zero fill and checks it at the devices, ``test_ecc_reset_pending`` checks the fill after a reset, and ``test_ecc_partial_writes`` shows the stated error for a partial write outside the filled range
