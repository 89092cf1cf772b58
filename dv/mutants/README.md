# Mutants

`table.csv` lists deliberate test bugs: one-line faults applied to a copy of `rtl/`, never to the product, to show that the named test catches them. `draw.py` drew the lines once with shuf from a fixed random source and picked each fault from its fixed operator list, half of them on control lines. The table was committed before any run. A row leaves it only if it does not build or its line is gone, and later draws only add rows.

`make mutants` runs `run.py`, which applies each row to its own copy under `build/mutants/` and runs the test folder named in the row with pytest, stopping at the first failure. Lines move while the RTL is edited, so the old text is looked up in its file rather than by line number. It is taken when it is the only copy in the file, or the copy nearest the listed line within 60 lines. A copy that slang cannot elaborate as the small build, or whose unit harness does not compile, does not build.

| result | meaning | counts as |
|---|---|---|
| killed | the test failed, the testbench's cycle watchdog included | kill |
| survived | the test passed | failure of `make mutants`, unless waived in `waivers.csv` |
| does not build | the copy does not compile | failure of `make mutants`, and the row leaves the table |
| time-out | the test ran past the wall-clock limit (30 minutes) | failure of `make mutants` |
| line gone | the old text is no longer in the file | reported, and the row leaves the table |

A survivor gets a new test or is proved equivalent with eqy. At most two survivors may be waived, each with its reason in `waivers.csv`. The results of each run are written to `build/mutants/results.csv`.

## Results

The results come from one full run of `run.py` with three jobs on a shared machine, after the scheduler's forward-progress rework and the refresh split. Of the 30 rows then in the table, 27 were killed, 2 survived and M23 had lost its line, so M23 left the table. Two rows were then drawn with `draw.py 2` (M31 in control logic, M32 in data) and run alone. M32 was killed at once. M31, a reset value of the registered urgent-read flag, survived its first run, because the queues are empty for the cycle in which that value is seen. The assertion `oldest_from_urgent_a` (the oldest urgent entry register is set only from an urgent pick two cycles earlier) was then added to the scheduler, and it kills M31. The last column gives the check that failed, as recorded in the earlier runs for the rows that they killed. Both survivors change logic that does not reach an output and are waived with their reasons in `waivers.csv`.

M33 was not drawn. It was written by hand as a forward that takes the lower 32 bytes of its line from the forward before it, which is an older write when both forwards serve one block, and it names `test_forward_sources`. It was run alone with `run.py --ids M33` and killed by the reference model, which found the first read that shows the two writes of a round torn. With the earlier reference model, which let each byte come from its own write, the same test passes on the same copy.

In the clean-clone run of `.ci/run` after inline ECC was merged, M12 had lost its line, because the insertion stage's sequence counter now also counts a fill's second number, so M12 left the table. M34 to M51 were not drawn. They were written by hand for the inline ECC units and the queue logic of inline ECC, nine in control logic and eight in data, and each names the fastest test that reaches its logic: the check byte store (a partly written word taken as whole, an injection that ignores its allow input), the zero fill (an end that does not wait for the queue, a column that runs into the check columns), the cache (an LRU order that a data RD does not refresh), the insertion window of DR24 (the previous cycle's allocation dropped, a replaced line kept by a queued read), the write queue (a read's write left in a check WR against DR25, an urgent check WR that waits against DR27, a gather taken on a data WR), the decoder (a corrected word returned uncorrected), the read check (errors counted in words that the read does not need), and the partial words (a write that issues while it waits for its fill, a fill read that takes its write's sequence number, a merge that overwrites written bytes with the fill, a merge that takes its next fill only when idle, and a merge that drops the poison of a failed fill). Each group of rows was committed before its first run. The last run, `run.py --ids` with four jobs beside other builds after the partial words were merged, killed every row in 6 to 90 seconds, and M51 was run alone after it and killed in 30 seconds. M41, the DR25 row first written, lost its line when fills became readers of the insertion stage, so it left the table and M51 makes the same fault on the new line.

M48, M49 and M50, the three rows in the merge step, lost their lines when the merge step became a pipeline, so they left the table. 
M52 to M59 were not drawn. They were written by hand for the logic added by the fixes of inline ECC after that, six in control logic and two in data, and the table held them before their first run: a left-out write that is never marked (M52), a kept cache line that is never set (M53) or is ignored by the victim choice (M54), a merge that loses a slot read granted before its line read (M55) or merges a slot whose write back is still in flight (M56), a registered FIFO head that misses a push into the slot behind it (M57), a read fill of a reserve line that also reaches the ports (M58), and a write queue status that a read in its grant cycle clears (M59). Run with `run.py --ids` beside other builds, every row was killed in 35 to 174 seconds. M59 first survived `test_ecc_write_queue_status`, whose status reads then fell only on cycles without a grant, and was killed once the test read the status at random gaps while both ports read.

M60 was not drawn. It was written by hand as a decode fault of the ECC counter block, which takes its word index from address bits [3:2] instead of [4:2], so words 5 to 7 of every channel's block answer without PSLVERR. `run.py --ids M60` killed it in 15 seconds, and a run of the whole table with three jobs after that killed 52 of its 54 rows, with M20 and M28 surviving and waived.

| id | unit | kind | file | result | caught by |
|---|---|---|---|---|---|
| M01 | regs | control | `ydm_regs.sv` | killed | register model mismatch |
| M02 | seq | data | `ydm_seq.sv` | killed | bus not owned |
| M03 | datapath | control | `ydm_port_arb.sv` | killed | grant rd 000100 wr 000000, expected stream 11 |
| M04 | refresh | data | `ydm_refresh_credit.sv` | killed | bank 6 unrefreshed for 26 tREFIpb (bound 25) |
| M05 | sched | control | `ydm_timing.sv` | killed | sequencer SRE never granted |
| M06 | seq | control | `ydm_opctl.sv` | killed | the sequencer testbench stopped on an index error in its own trace check |
| M07 | refresh | control | `ydm_refresh.sv` | killed | urgent request below the limit |
| M08 | sched | data | `ydm_timing.sv` | killed | drain left 64 reads and 48 writes |
| M09 | refresh | control | `ydm_refresh_credit.sv` | killed | debt_o 1, model -3 |
| M10 | datapath | control | `ydm_port_arb.sv` | killed | ins_valid_o |
| M11 | refresh | data | `ydm_refresh.sv` | killed | bank 1 unrefreshed for 38 tREFIpb (bound 37) |
| M12 | txq | data | `ydm_txq_ins.sv` | line gone, left the table | killed by a queue model mismatch before its line changed |
| M13 | port | data | `ydm_port.sv` | killed | RTL assertion r_idle_count_a |
| M14 | refresh | control | `ydm_refresh.sv` | killed | all-bank refresh without fallback |
| M15 | seq | data | `ydm_seq.sv` | killed | condition not reached |
| M16 | regs | control | `ydm_regs.sv` | killed | register model mismatch |
| M17 | port | control | `ydm_port.sv` | killed | ready asserted in reset |
| M18 | refresh | control | `ydm_refresh.sv` | killed | bank 1 unrefreshed for 38 tREFIpb (bound 37) |
| M19 | regs | data | `ydm_regs.sv` | killed | register model mismatch |
| M20 | regs | data | `ydm_counters.sv` | survived, waived | waived in `waivers.csv` |
| M21 | refresh | control | `ydm_refresh.sv` | killed | calibration off interval |
| M22 | txq | control | `ydm_txq_wr.sv` | killed | RTL assertion pin_target_a |
| M24 | port | data | `ydm_port_tags.sv` | killed | RTL assertion issued_present_a |
| M25 | txq | control | `ydm_txq_wr.sv` | killed | queue model mismatch |
| M26 | sched | data | `ydm_sched_page.sv` | killed | `test_page_adaptive`: RTL assertion timeout_in_limits_a |
| M27 | datapath | data | `ydm_port_arb.sv` | killed | grant rd 000000 wr 000010, expected stream 11 |
| M28 | txq | data | `ydm_txq_ins.sv` | survived, waived | waived in `waivers.csv` |
| M29 | sched | data | `ydm_timing.sv` | killed | RTL assertion command_legal_a |
| M30 | datapath | data | `ydm_phy_if.sv` | killed | phy_retrain_ack_o |
| M31 | sched | control | `ydm_sched_mode.sv` | killed | RTL assertion oldest_from_urgent_a |
| M32 | regs | data | `ydm_regs.sv` | killed | register reset values |
| M33 | datapath | data | `ydm_wrdata.sv` | killed | `test_forward_sources`: the read tears a write |
| M34 | ecc | data | `ydm_ecc_wcheck.sv` | killed | `payload_against_model`: enable 0xeeff00ff0000eee7, expected 0xeaff00fb0000aa25 |
| M35 | ecc | control | `ydm_ecc_wcheck.sv` | killed | `payload_against_model`: byte 56 is 0xe9, expected 0xeb |
| M36 | ecc | control | `ydm_ecc_zero.sv` | killed | `fill_order_and_end`: the fill ended with 10 pieces in the queue |
| M37 | ecc | data | `ydm_ecc_zero.sv` | killed | RTL assertion data_column_a |
| M38 | ecc | control | `ydm_ecc_cache.sv` | killed | RTL assertion read_pinned_a |
| M39 | txq | data | `ydm_txq_ins.sv` | killed | `retagged_in_window`: an entry is check-ready for a group that the cache does not hold |
| M40 | txq | control | `ydm_txq_rd.sv` | killed | `random_reads`: an entry is check-ready for a group that the cache does not hold |
| M42 | txq | control | `ydm_txq_wr.sv` | killed | `dr27_urgent_check_wr_does_not_wait`: the urgent write still waits |
| M43 | txq | data | `ydm_txq_wr.sv` | killed | `dr25_reads_and_write_meet_check_wr`: a write left the queue after its data WR |
| M44 | ecc | data | `ydm_ecc_dec.sv` | killed | `single_errors`: data_o |
| M45 | ecc | control | `ydm_ecc_read_check.sv` | killed | `decode_at_ratio_16`: error |
| M46 | txq | control | `ydm_txq_wr.sv` | killed | `test_txq_fill`: a write waiting for its fill is ready |
| M47 | txq | data | `ydm_txq_ins.sv` | killed | `test_txq_fill`: RTL assertion wr_seq_a |
| M51 | txq | control | `ydm_txq_ins.sv` | killed | `dr25_reads_and_write_meet_check_wr`: the check WR carried 0x3, not W0 alone |
| M52 | txq | control | `ydm_txq_wr.sv` | killed | `left_out_write_goes_with_next_check_wr` |
| M53 | txq | control | `ydm_txq_rd.sv` | killed | `urgent_line_kept` |
| M54 | ecc | control | `ydm_ecc_cache.sv` | killed | `oldest_urgent_line` |
| M55 | ecc | data | `ydm_ecc_merge.sv` | killed | `merge_random` |
| M56 | ecc | control | `ydm_ecc_merge.sv` | killed | `merge_same_slot` |
| M57 | prim | data | `ydm_fifo_head.sv` | killed | `fifo_random` |
| M58 | datapath | control | `ydm_rdret.sv` | killed | `test_ecc_partial_writes`: RTL assertion fill_tag_waiting_a in the port's tag table |
| M59 | regs | control | `ydm_channel.sv` | killed | `test_ecc_write_queue_status`: WRQ_EMPTY read 0 with no write queued |
| M60 | regs | control | `ydm_regs.sv` | killed | `reset_values`: PSLVERR low on a read of 0x0814 |
