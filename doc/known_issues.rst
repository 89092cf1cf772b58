Known issues
============

This list holds every missing feature, layout miss, failing test, missed target and known weakness of the current state, one line each with its reason. A failing test stays in the suite. It is marked as an expected failure that names its line here, so ``make test`` still runs it and reports it without failing.

Missing features
----------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K98
     - Refresh management against row hammer is not built
     - It is the next feature of the later work. Activation counts per bank and RFM commands are not yet in the RTL, the specification or the device model.

Layout
------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K4
     - The ECC cache has RTL newer than its layout, and the large build is not laid out whole
     - The ECC cache's row in the README is its layout at ``209cfdf``, before the inputs that keep the line of the oldest urgent read from replacement (``keep_i`` and ``keep_line_i``). It has not been laid out since, because its detailed router needs 16.6 GB and must run alone on the machine, as the PHY interface's at 18.8 GB must too. Every other unit of the README's layout table passed at a revision whose sources differ from the current ones at most in comments, in assertion blocks and in package items that the unit does not use (``syn/layout_sources.py``). The large build is timed by ``make synth`` but not laid out whole, so the unit layouts leave paths between units checked only against each unit's 20% port budgets, hold across a unit boundary checked only against the receiver's 10% minimum input delay, and the synchronized reset's net between units untimed (README, Layout).

Failing tests
-------------

Each test below fails and stays in the suite as an expected failure of ``make test``. The case of each is kept with its command log under ``build/sim`` when the test runs.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K32
     - ``test_target_idle_latency``
     - Target missed. The idle read to a closed bank takes 26 cycles from the AR handshake to the first R beat in 29 of 30 samples, but 29 cycles in one, in which a REFPB of another bank below the postpone limit issues in the cycle of the AR handshake. That refresh was decided a cycle before the read could be seen, and the read's ACT then waits for tPBR2ACT. Refreshes that would issue after the handshake are held for the read. The target is RL + 14 = 26 cycles. With a REFPB in the handshake cycle the floor is tPBR2ACT + tRCD + RL + 2 = 27 cycles, above the target, so no scheduler change can meet it in that case.
   * - K84
     - ``test_switch_hold_paydown``
     - Target missed when a refresh is in progress at the request. The switch is requested 4 cycles after a repayment REFAB issued, and it takes 172 cycles beyond drain and PHY lock against 150, of which 131 are the rest of that REFAB (tRFCab is 135 cycles at point 0). The specification counts the rest of a refresh in progress when ``OP_HOLD`` or ``OP_DRAIN`` ends (Operating points), and no mode-register write or frequency change can start while the device refreshes. Without that refresh the switch takes 41 cycles, which the test asserts as an ordinary check.
   * - K101
     - ``test_target_random``
     - Target missed. Six ports of uniform random 64-byte accesses over every bank of every channel, two reads per write, keep 60.7% to 61.3% of each channel's data bus busy at point 0 over the 20,116-cycle window in the test's one stream, in which each port takes IDs 0 to 15 in turn, issues its accesses in the fixed order read, read, write and keeps up to 128 bursts outstanding. The figure holds for that stream only, and other streams of the same workload were not measured by ``make test``. The target is 65%, and the figure is taken at the scheduler settings recommended for bandwidth. With tRRD of 3 cycles the data bus can be busy in at most two thirds of the cycles, because every piece needs its own ACT, so 65% needs 97.5% of the ACT opportunities. The channels use 91.0% to 91.9% of them, with refresh and about 155 read-write turnarounds per channel in the window.
   * - K105
     - ``test_refresh_rounds_fallback_off``, ``test_refresh_rounds_long_holds``, ``test_power_hold_probe_repaid_per_bank``, ``test_power_hold_probe_pde_at_limit``
     - Weakness of the specification. With ``FALLBACK_CYCLES`` 0 and a postpone limit of 28 (seed 54), a PHY hold leaves debt above the limit and the engine repays it per bank. Its last repayment REFPB (cycle 5504) leaves the debt at the limit, and the next credit takes it to 29 before the next REFPB may issue (cycle 5520). ``test_refresh_rounds_long_holds`` (postpone limit 12) meets the same case at the end of the repayment of its first hold, where the REFPB of cycle 10995 leaves the debt at 12 and a credit takes it to 13 less than tPBR2PBR later. The power and hold probe shows the same at seed 151 (postpone limit 44, excess 4 after a retraining hold that ends in cycle 6829), where the REFPB of cycle 7006 leaves the debt at 44 and the credit of cycle 7035 takes it to 45. At seed 108 (postpone limit 16, derating shift 1, so credits come every 58 cycles and REFPBs every 44) the repayment REFPB of cycle 17147 leaves the debt at the limit and a credit takes it to 17 in cycle 17158. Registers, Refresh says the debt is at or below the postpone limit from the K-th refresh on, and Interface, Refresh allows it above the limit after a PHY hold until it is next below the limit. The testbench's debt check applies the first reading, under which the RTL is at fault, while under the second the check is too strict.
   * - K106
     - ``test_refresh_derate_fall_limit36``
     - Weakness of the specification. At a postpone limit of 36 (seed 39) no ACT, RD or WR issues between the REFPB of bank 10 in cycle 3271 and that of bank 0 in cycle 3315, while 35 reads and 5 writes to other banks are queued. Neither REFPB is urgent and the refresh engine blocks no bank. The channel is in write mode with 7 writes queued against a ``WR_LOW_WM`` of 6, so the mode cannot end. The writes to banks 9 and 11 wait behind rows kept for reads, and those to bank 10 wait for its REFPB. Read and write modes counts an entry to a bank under refresh as eligible, so write mode holds the channel idle for up to tRFCpb (68 cycles), and reads may not activate in it. Excluding an entry to a bank under refresh from the eligible entries, with the refresh engine's per-bank busy flags brought to the scheduler, removed the stall in a trial that was not kept. The derating fall itself plays no part.
   * - K109
     - ``test_power_hold_probe_repaid_all_bank``
     - Weakness of the specification. With the all-bank repayment, the last REFAB of a repayment can leave the debt at or just below the postpone limit, and the credits of its tRFCab then take the debt above the limit before any refresh may issue. At seed 159 (per-bank refresh, postpone limit 20) an update hold ends in cycle 8524 with the debt at 49. REFABs issue in cycles 8525 and 8664, the second leaves the debt at 19, and the credits of cycles 8669 and 8786 take it to 21 while that REFAB runs until cycle 8799. Registers, Refresh gives ``K`` = 3 for this repayment, so the debt is at or below the limit from the third refresh on (due by cycle 8839), while Refresh allows the excess only until the debt is next below the limit. The testbench's debt check ends the allowance when the debt is first back at the limit. Four of the 60 drawn probe runs end in this way, two of them with a self-refresh within the repayment.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K93
     - Parts of inline ECC are checked only by an assertion, a unit test or a bounded proof
     - ``make formal`` checks the queue hazard rules with ECC on to a bounded depth of 12 cycles at its formal size, without induction. The ECC cache keeps its 8,192 bits in flops (53,437 cells per channel in its layout). The check WR payload FIFO (8 entries) relies on the scheduler waiting while ``ecc_wr_ready_o`` is low, and a check WR at the head of the in-order FIFO relies on the write-to-read turnaround for its one update cycle. Consecutive merges overlap in the merge step's unit test, and the top-level tests were not checked for overlapping merges. The rule that a write left out of one check WR takes no new forward is checked at the top level with whole-piece reads only, so a left-out write met by a partial read or a fill is seen only in the queue unit test. The poison bits are kept twice (in the merge step for forwards and in the check byte store for check WRs).
   * - K95
     - With ECC on, a read whose cache line is replaced before it becomes the oldest urgent entry issues a second check RD
     - A line is protected by issued data RDs and check RDs in flight, and the line of the channel's oldest urgent read or fill is kept from the cycle after it becomes the oldest urgent entry until its data RD (Inline ECC, "Reads"). An entry whose line is replaced earlier fetches its check piece again, which costs bandwidth only, because ``B_E`` counts one check RD from the cycle in which the entry becomes the oldest urgent entry. ``test_ecc_refetch_bound`` shows 19 of 1,088 reads refetched, none after they were the oldest urgent entry. ``test_ecc_oldest_urgent_line`` reached its case in 6 of 28 rounds, a refresh of the read's bank between its check RD and its data RD with 18 or 19 other groups fetched, and the read issued one check RD in each. That test keeps only rounds in which the refresh order puts the read's bank last, and it skips the others.
   * - K99
     - The testbench's bound checks compute ``B_E`` and the partial-write term of the write bound by a form that holds only at small ``FILL_LINES``
     - The checks in ``dv/env/aging.py`` and ``dv/tests/progress_audit.py`` give the specification's values (Inline ECC, "Scheduling and bounds with ECC") only while ``FILL_LINES`` is at most 4 for ``B_E`` and at most 7 for the reserve-line term. Every top-level test runs at the reset value 4.
   * - K100
     - A refresh below the postpone limit can close a row with queued writes that wait for their check WR
     - In ``test_ecc_refresh_limit`` (seed 1) a REFPB of bank 3 issued at cycle 3791 with a debt of 1, and its PRE at cycle 3782 closed row 0 while six writes of that row waited for their check WR and about 22 more were queued, with banks 12 to 15 idle and not yet refreshed in that round. The specification prefers banks with no pending row hit (Refresh) but does not say whether a write that waits for its check WR counts as one, so this is not shown to break a rule. It costs a row cycle and the check WRs' turnarounds.
   * - K10
     - Write latency (WL) must be at least 2 cycles
     - The write data of a WR is fetched from the write data buffer in the cycle after the WR. The specification states the limit (Timing sets, WL), and the register block does not check it.
   * - K11
     - The arrival guard that keeps sequence numbers within their span is not reached by any test
     - Sequence numbers are 14 bits and order the queued entries only while they span fewer than 8,192 arrivals. Past that, a younger write could be taken as the oldest urgent entry ahead of an older read that it depends on, and the channel would stop. The channel arbiter therefore grants no piece while a queued entry is 8,128 or more arrivals older than the next (Scheduler, oldest urgent entry), so the span stays below the limit by construction. Only a PHY hold long enough for thousands of forwards and merges could bring the guard into play. ``test_hold_span`` offers pieces through holds of 12,000 and 8,400 cycles, but the ports accepted at most 444 read and 108 write bursts during a hold, so the guard was never active in simulation. The assertion ``seq_span_a`` in ``ydm_txq`` checks the span in every simulation.
   * - K12
     - Refreshes forced at a bank's own deadline are served one bank at a time
     - Several banks falling due in one interval take about tRP + tPBR2PBR + 3 cycles each, which the specification's idle read latency section allows for.
   * - K13
     - The port arbiter is about 34 gate levels deep before synthesis
     - Mapped alone (``make synth-port_arb`` at ``1a7a221``) it is 20 cells and 873 ps from its inputs to its outputs, with 377 ps of slack under the port budgets, the aged-order pick included. In the channel it takes 16 cells and 792 ps of the path from insertion stage 2 to the return buffer's quota flags, which failed by 37 ps at ``10cf268`` and passes since the quota flags are formed on both sides of the grant. At ``6c1ca13`` the worst path into its aged order has +478.2 ps (``make synth-channel``), and the path from insertion stage 2 to a line count of the return buffer has +161.3 ps in the assembled large build (``make synth``). The arbiter was not synthesized alone at that revision (Verification plan, "Synthesis and layout runs").
   * - K14
     - Each channel has a 32 x 576 in-flight write RAM in addition to the two RAMs of the architecture's RAM table
     - It holds write data between the buffer read and the serializer for write latencies up to 63 cycles.
   * - K15
     - The simulation models of the ASAP7 register-file macros take the enables and mask bits as active high and the read data as held while the read enable is low
     - The platform's Verilog models do not match their own LEF and Liberty pin names, and the Liberty files give no polarity.
   * - K18
     - The testbench checks that control outputs are low in reset only from the second reset cycle
     - The simulator models the asynchronous reset by its falling edge. Under a random initial state the internal reset net can start low and never fall, so flops are reset only at the first clock edge in reset.
   * - K82
     - The device model does not return to point 0 on a controller reset
     - The reset tests move it to point 0 when the next initialization starts, as the specification's reset section states.
   * - K86
     - A row opened for a mode's own queue can wait for its CAS through a long next mode
     - The kept-row rule bounds the CAS of a row opened for the queue of the other mode (``kept_cas_bound_a``). A row opened for the current queue that is left without its CAS, because an ordinary change of mode waits at most 15 cycles for it or because the oldest urgent entry changes the mode, waits through the next mode. A broader form of the assertion fired in ``test_progress_sweep`` runs (small build point 2 seed 5, large build point 0 seed 10). Two fixes were tried and each let an entry of the scheduler case ``random_mixed_traffic`` wait more than 650 cycles past the age cap, so neither was kept.
   * - K87
     - The aging bound is a limit on starvation, not a latency figure
     - The bound of every read and write (Scheduler, "Aging bound") charges B for every older queue entry and every piece ahead, so it is 92,078 to 190,420 cycles on the large build and 46,594 to 99,444 cycles on the small build at the project's settings. The largest waits seen are about 1,500 cycles, and a test's cycle watchdog usually stops a starved request before the bound does. The check catches a lost or starved request, not a slow one.
   * - K88
     - A refresh forced at a bank's own deadline below the urgent threshold is not recognized by the top-level progress and aging checks
     - The specification does not state that deadline, so the checks count a forced refresh only from the debt counted in the command log. A test that meets such a refresh could fail where the specification allows the wait.
   * - K89
     - A postpone limit at or below ``G`` is outside the rule of the refresh settings
     - The specification requires ``POSTPONE_LIMIT > G`` and flags a lower limit in ``CHAN_STATUS.REF_LIMIT_LOW``. A refresh is then urgent from a debt of 1 and the debt may pass the limit, up to ``G + 1``, which the top-level debt checker applies as its bound. With a temperature read or calibration interval shorter than ``D_ref`` the specification states no bound, and the checker allows one credit of slack above its bound. Everywhere else it allows none. Outside the ``test_refresh_limit_*`` tests the checker takes ``G`` of the four timing sets together, which at derating shift 3 is up to 3 credits above that of the top point's set. A REFPB that would take the debt below minus ``PULLIN_LIMIT`` is recorded but does not fail a test, because a REFPB at a bank's own deadline may come at any debt and the specification does not state that deadline.
   * - K91
     - A rise of the derating that stops per-bank refresh while an urgent REFPB waits holds ACTs until the REFAB that replaces it, and the specification states no bound for that change of mode
     - In ``test_refresh_derate_during_urgent`` (small build, point 0) a temperature read raises the derating from shift 1 to shift 2, where ``8 * tPBR2PBR > 7 * R``, 16 to 36 cycles after a PHY update hold, with reads and writes queued to every bank. Over seeds 1 to 5 the debt was at or above U (22 to 30) in 24 rises. An urgent REFPB had issued at the end of the hold, and with the debt still at U or above the next one was due. By the specification's urgent all-bank rule every bank is then closed and a REFAB follows, and the test holds it to 135 cycles (tRFCab, the larger step of the two modes) after that REFPB, plus M for each temperature read between. No REFPB followed, and the REFAB issued 36 to 56 cycles after the rise and 68 to 75 cycles after the REFPB, with one temperature read between. The channel issued no ACT for 35 to 68 cycles before the REFAB and for 170 to 203 cycles across it (tRFCab is 135), or 309 to 320 cycles where the debt was still at U after it and a second urgent REFAB followed. A bank closed between the REFPB and the rise with a piece queued to it waited 198 to 430 cycles for its next ACT, and more than 300 only where a second REFAB followed before it. In the 6 rises with the debt below U (19 to 21) ACTs went on until the REFAB became urgent, 56 to 118 cycles after the rise, and in one of them a REFPB issued 32 cycles after the rise. Every hold ended at the first REFAB, or at the second where the debt was still at U after the first, none waited for a REFAB that was not urgent, the debt stayed within the postpone limit (largest 31), and the progress audit and the aging bound passed. A unit case of the refresh engine shows a REFPB 4 cycles after the data of the MRR that set a tREFIpb of 20 (cycles 2261 and 2265). A change that dropped the pending REFPB when per-bank refresh stops did not remove that REFPB and was not kept. The bank that the engine chose for the waiting REFPB cannot be seen at the ports, and a refresh forced at a bank's own deadline with the debt below U (K88) was not produced.
   * - K92
     - With a pull-in limit of 0, a REFPB can issue at a debt of 0 or below after an all-bank repayment
     - In ``test_refresh_limit_fallback_repayment`` a REFPB issues in the idle gap after each repayment REFAB (cycles 4826, 10800, 16832 and 22806), and ``test_refresh_limit_fallback`` shows more, with no bank near its window. The specification allows a REFPB at a bank's own deadline at any debt but does not state that deadline, so the checker records these and does not fail on them. The extra refreshes cost bandwidth, not correctness.
   * - K102
     - ``make formal`` proves the harnesses' own statements of the properties, not the modules' concurrent assertions
     - Yosys takes immediate assertions and single-expression properties only, so each harness in ``formal/`` restates the rules it proves. The ``YDM_ASSERT`` properties of the modules run in every simulation and are not read by the proofs. A module assertion named as proved (for example ``block_ahead_a``) is proved only in the form that its harness restates, and a module assertion that no harness restates is checked by simulation alone.
   * - K103
     - A refresh of the old refresh mode can issue one cycle after a change of the derating takes effect
     - The derating value reaches the refresh engine three cycles after the temperature MRR's data. A REFPB or PRE granted in that cycle, after a rise into all-bank refresh, or a PREA or REFAB granted in it after a fall, still issues one cycle after the new rate applies, and an urgent REFPB stays requested across a rise (Registers, Refresh). The refresh unit case ``refresh_derating_falls_during_all_bank`` holds its grants for 6 cycles after each change to keep to the cases that the specification states. The credit count is not affected.
   * - K104
     - The kept-row bound rests on one urgent change of mode between the ACT and the CAS
     - A row opened for the queue of the other mode holds that queue's mode until its CAS, and its hits rank first once the mode has run for tRC. The other queue's oldest urgent entry may end the mode after tRC. By reasoning, a run of such urgent changes, each ending the mode before the row is served, could keep the row past ``B``. No run has shown it. ``test_kept_row_bound`` checks only the ACTs whose mode a later CAS shows, because the mode in force at an ACT between two modes' CASes cannot be seen at the PHY interface.
   * - K108
     - Power-down entry can follow a credit that takes the debt to the postpone limit
     - The sequencer launches power-down entry while the debt is below the postpone limit, and a credit can arrive between the launch and the PDE. A channel in power-down with per-bank refresh at a derating shift of 1 (tREFIpb 58 cycles) wakes for one urgent REFPB at a time and powers down again 68 cycles after it, so each PDE, PDX and REFPB takes 90 cycles and pays one credit, and the debt climbs to the limit. At seed 108 of the power and hold probe the RTL before the sequencer's idle count stopped during PHY holds issued PDE in cycle 13524 with the debt at the limit, where Power-down and self-refresh allows no entry. With the current RTL that seed no longer reaches the case, and no test reaches it.
   * - K110
     - A retraining acknowledge can come before the PREA that closed the last open bank has had its tRPab
     - In ``test_retrain_in_power_down_open_rows`` the PREA after the power-down exit issues in cycle 723 and the acknowledge rises in cycle 725, with tRPab of 11 cycles. Update and retraining asks for every issued command to have completed, and does not say whether a precharge completes when it issues or after tRPab. No check of the testbench covers it.

Weaknesses of the protocol models
---------------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K20
     - The scheduler-pipeline Murphi model bounds the oldest urgent entry's wait in model cycles only
     - The rows run checks a bound of 17 model cycles with one bank, full pieces, a read queue of one, and no refresh, PHY hold or maintenance. The stated bound in controller cycles, with the age cap, is left to simulation (``urgent_bound_a``).
   * - K21
     - The Murphi models stop at a write queue of two, and the pipeline model runs in two cut-down settings
     - A write queue of three, or all pieces with both rows and the bound at once, does not finish within five minutes (Protocol models, "Sizes and results").

