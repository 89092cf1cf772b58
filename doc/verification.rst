Verification plan
=================

The controller is verified against its specification (``doc/interface.rst``) by a testbench that was written from the specification and the top-level ports. Expected data comes only from the transaction-level reference model, and every command at the PHY interface is checked by the command-level device model. The top-level testbench and models were written from the specification and the port list without reading the RTL bodies. Where the RTL and the specification disagree, the specification decides which is fixed.

Testbench
---------

The top-level testbench (``dv/tb/ydm_tb.sv``) wraps ``ydm_top`` for either build and brings the AXI and APB ports out under the names that cocotbext-axi and cocotbext-apb expect. The environment in ``dv/env`` is built with pyuvm on cocotb 2.1 and runs on Verilator with assertions enabled and a random initial state.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - AXI agents
     - ``dv/env/axi_agent.py``
     - One cocotbext-axi master per port, random RREADY and BREADY backpressure and random W gaps
   * - APB agent
     - ``dv/env/apb_agent.py``
     - cocotbext-apb master, register programming from ``dv/common/ydm_regmap.py``
   * - Reference model
     - ``dv/model/ref_model.py``
     - Sequential byte memory with the AXI ordering rules of "Outcomes on one address", kept as the retired content of each byte and the write pieces whose arrival or order is still open
   * - Device model
     - ``dv/model/device.py``
     - One per channel. Sparse data, every command checked against the active timing set, bank state and power state, refresh deadline and refresh count of every bank, set point. Read data delayed by a fixed read delay is in flight until its last cycle at the PHY, so a frequency request, PDE or SRE in that time fails
   * - Refresh debt
     - ``dv/model/refresh_debt.py``
     - One per channel with refresh enabled. The debt counted from the command log, held to the postpone limit, the credits of PHY holds and one credit across a power-down
   * - PHY model
     - ``dv/model/phy.py``
     - Read data at RL plus the device model's fixed read delay (0 unless a test sets one), write data capture at WL, frequency, initialization, update and retraining handshakes. For a request that arrives in a sequence, in power-down or self-refresh, or with the debt at the postpone limit, the update window starts once the sequence or exit has ended and the debt counted by the debt checker is below the limit. A refresh running in the window's first cycle, or issued in it, adds its rest. A pending request must bring PDX or SRX within the window, and no acknowledge may rise in power-down or self-refresh
   * - Consistency check
     - ``dv/model/consistency.py``
     - Applies every queued write in arrival order to a copy of the device memory and compares the result with the reference model
   * - ECC command check
     - ``dv/model/ecc_commands.py``
     - One per channel with inline ECC on. The rules of the specification's "Writes", "Reads" and "Commands at the PHY" on the command stream and the write masks (Inline ECC checks)

The consistency check follows the flushing method of *Formal Verification of Pipelined Processors: Term-Level Flushing* and the completion functions of *Systematic Verification of Pipelined Microprocessors: Completion Functions*. The queued writes are the partially completed instructions. Completing them in arrival order must give the state of the sequential specification machine, which is the reference model. It reads only the names listed in ``doc/architecture.rst`` under "Verification access". With inline ECC on, the device holds the old check bytes of a queued write, so the check waits until ``CHAN_STATUS.WRQ_EMPTY`` is set on every channel and then also requires every written word to carry its code, or the poison pattern where a test expects one. Words whose bits a test inverts at the device, or that it names as tolerated, are left out of both comparisons.

Every test has a fixed seed and a cycle watchdog. The device model fails a test on the first forbidden command, and the reference model fails it on the first wrong byte, response or order. At the end of every test each accepted burst must have been answered exactly once.

The reference model checks each read piece at its RLAST. The bytes it shows must come from one arrival order in which each write piece that arrived is seen whole. A write is known to have arrived when its B came before the AR, when an earlier read of the same port or a read answered before the AR saw it, or when a known write of the same port follows it. A byte that only one write can give means that write arrived after every other arrived write of that byte, so the model adds that order, and it fails the read when the orders added for its bytes form a cycle, because then the read mixes bytes of two writes. A byte that no arrived write can explain rules its writes out, so none of their bytes may show. Bytes that several writes can give, because the writes hold equal values there, are then tried one write at a time, with each choice followed through the other bytes. The search stops after 20,000 states for one piece, and a read still undecided then fails. In a run of every top-level test no piece needed more than 2 states. The orders that every explanation of a read shares are kept for later reads. When writes retire, each byte whose last writers agree takes their value, and the last writers of a byte whose order is still open stay pending with that byte alone, so a later read must still see each of them whole.

The device model checks every bank against the device's refresh window, 144 tREFIpb of the timing set and derating in force, restarted at SRX. The controller's own debt is counted from the command log by the rule of the specification's refresh registers section and must stay at or below the postpone limit, except for the credits that accrue while an update or retraining acknowledge or a frequency handshake holds the command bus, and one credit from a PDE until the end of the exit that follows it. A credit is counted every R cycles (``floor(T_REFI / 16)`` shifted right by the derating), and a new derating counts from the third cycle after the data of the temperature read that set it. After a hold the checker takes h, E, C, T, s and K as the specification's refresh registers section gives them, and the debt must be back at the limit by h + C + (K - 1) * T, plus M for every temperature read or calibration command issued in between. Before the first refresh of the repayment the debt may rise only by the credits of the close, and a second hold before the repayment ends fails. The excess of a power-down is held to the same deadline, with h taken tXP and 8 cycles after the PDX. A frequency request must be raised with the debt below the limit. The cycle in which an update or retraining request is taken cannot be seen at the ports, so for those only the acknowledge is followed. No credit of slack is allowed where the specification states the bound. With a postpone limit above G and temperature read and calibration intervals of at least D_ref the bound is the limit. A lower limit breaks the specification's rule, and the debt is then held to G + 1, as the specification states. With a shorter interval one credit of slack is allowed (K89). G is taken at the largest derating table entry, for the timing set in use in the ``test_refresh_limit_*`` tests and for the largest of the four sets elsewhere. A REFPB pays down to minus the pull-in limit and a REFAB to minus the larger of the pull-in limit and 15, and a payment that would pass its floor is recorded. The refresh unit test holds the debt to the limit without slack. The count starts when the REFAB of initialization has had its tRFCab, and the sequence ends a few instructions later. The specification also leaves open whether the cycle in which initialization completes counts toward the first credit interval. Every credit is therefore held against the allowance only 5 cycles after it is counted (``COUNT_LEAD``). A refresh that issues in those cycles is not taken for a breach, and a debt that stays above the allowance for longer is. The ``test_refresh_limit_*`` tests measure the lead from the first cycle in which ARREADY is high, which the specification places in the cycle after initialization completes, and fail unless it is between 0 and 4 cycles. It is 4 in every channel of every run so far. ``dv/model/test_refresh_debt.py`` checks the checker against the specification's worked example, and shows that it fails a debt one credit above the limit, a refresh 6 cycles after the credit that brought the debt past the limit, and a power-down that leaves the debt two credits above it. The specification does not say whether the tXSR after SRX counts as self-refresh, and the count adds no credit in it. The check runs in every top-level test with refresh enabled, and ``test_review_sr_debt`` also compares the count with ``REFRESH_DEBT`` at its end. A rounds checker (``RefreshRounds`` in ``dv/model/refresh_debt.py``) follows the per-bank rounds of Registers, Refresh from the command log of a test that attaches it. The first round begins when the first initialization after a reset completes, a REFAB leaves the round as it is, and a REFPB to a bank that the current round has already refreshed fails while other banks are still owed theirs. The rule is applied to every REFPB, the urgent ones of a repayment included, although the specification states it outright only for a refresh that is not urgent and otherwise says that the owed banks keep their turn. It does not say what a self-refresh or a later initialization does to the round, so the checker stops at SRE and at a later initialization until the next reset. ``dv/model/test_refresh_debt.py`` shows that it passes rounds in any order with REFABs between them and fails a second REFPB to a bank before the owed banks, also across a REFAB.

Test timing sets
----------------

Every top-level test programs the four timing sets of ``dv/tests/cases/timing_sets.json``, which also holds the values not listed here. They are the project's own, in controller cycles, and match no particular device. Core timings are rounded up from nanoseconds at the 480 MHz controller clock, and CK-based minimums follow the CK of each point. Points 0, 1 and 3 share every core timing and differ only in CK (960, 480 and 240 MHz), so a timing that is the larger of a time and a number of CK cycles, such as tRRD, can only stay the same or grow from point 0 to point 3. Core timings are never shortened to meet a target, and the top point's set is checked against the project limits in ``dv/model/timing.py`` (tRCD and tRP of at least 9, tRRD of at least 3, tFAW of at least 10, tCCD_L of 4, tRFCpb of at least 65, tREFI of at most 1,900). Every target is measured at point 0.

.. list-table::
   :header-rows: 1

   * - Point
     - Beats per cycle
     - RL / WL
     - tRCD / tRP
     - tRAS / tRC
     - tRRD / tFAW
     - tCCD_S / tCCD_L
     - tRFCpb / tREFI
   * - 0 (7,680 MT/s)
     - 16
     - 12 / 6
     - 9 / 9
     - 21 / 30
     - 3 / 10
     - 2 / 4
     - 68 / 1,872
   * - 1 (3,840 MT/s)
     - 8
     - 11 / 5
     - 9 / 9
     - 21 / 30
     - 3 / 10
     - 4 / 8
     - 68 / 1,872
   * - 2 (3,840 MT/s, reduced voltage)
     - 8
     - 13 / 6
     - 11 / 11
     - 25 / 36
     - 4 / 12
     - 4 / 8
     - 68 / 1,872
   * - 3 (1,920 MT/s)
     - 4
     - 10 / 4
     - 9 / 9
     - 21 / 30
     - 4 / 10
     - 8 / 16
     - 68 / 1,872

Uniform random traffic needs one ACT for every piece, so at point 0 the data bus can be busy for at most 2 / tRRD and 8 / tFAW of its cycles, which is two thirds. The random-traffic target of 65% therefore needs 97.5% of the ACT opportunities, refresh and turnarounds included, and is missed (K101). The register reset values of the timing sets are those of the point 0 set.

Unit testbenches
----------------

The hardest units have testbenches of their own, each with an independent Python model.

.. list-table::
   :header-rows: 1

   * - Unit
     - Folder
     - Model
   * - Port front end
     - ``dv/unit/port``
     - Independent splitter and address map, a fake channel with random grant and fill latency, and fills that carry the ECC error bit at random in one test
   * - Queues and hazard tracker
     - ``dv/unit/txq``
     - Insertion-table model, in-order specification memory and device memory, consistency check every 7 cycles. With ECC on, directed cases only (``txq_ecc_tests.py``): the DR25 and DR27 sequences, a check WR chosen while a forward copies from a write that it carries, the check WR wait rule and the payload room
   * - Scheduler and timing engine
     - ``dv/unit/sched``
     - Queue stand-in, an independent device timing checker and a per-bank model of the adaptive page timeout. The stand-in can hold check-pending writes, whose check WR must reach column ``56 + (c >> 3)`` with the check bit of its ECC slot. With inline ECC on, the stand-in also keeps the reads' check-ready bits and plays the cache, and every RD's kind, column and ECC fields are checked against it. The bank model closes every bank at the PHY initialization start, and a directed case holds a row open through an initialization sequence, which must issue no PRE to it before, during or after the handshake
   * - Channel data path
     - ``dv/unit/datapath``
     - Cycle model of the PHY interface, write data path and return buffer, and of the arbiter
   * - Refresh engine
     - ``dv/unit/refresh``
     - Debt, rounds and per-bank refresh age, no credit before initialization, pull-in up to the limit after it, the hold for an idle read on its way in, temperature data taken only from the latest temperature read, the urgent threshold, and urgent refreshes granted only in the last cycle that the specification allows with the debt held to the postpone limit in every cycle
   * - Sequencer and coordinator
     - ``dv/unit/seq``
     - Microcode walker with a PHY handshake model, which also checks the point and ratio presented with the PHY initialization start, and that the precharge hold follows bus ownership in initialization sequences only. A data-in-flight input held low past the precharge-all of a switch must hold the load step and ``CHAN_STATUS.POINT`` until the first cycle in which it is high. A pending PHY update or retraining must wake the channel from power-down, start no power-down entry when it rises in the cycle of the launch, and keep the channel active when it rises during the exit that leads to self-refresh
   * - PHY interface and timing engine
     - ``dv/unit/phy_if``
     - The test plays the scheduler on slot 0 from the ready bits and a PHY that returns read data 0 to 6 cycles after RL, with the four project timing sets loaded in turn once no data is in flight. Every piece and mode-register value is compared with the bytes that the PHY sent, at the ratio of its RD. In every cycle the data idle and idle flags must equal the absence of data in flight (read data as received), and the power-state ready bit must be high exactly when the last read data arrived at least one cycle before and write data ends within one cycle. A second bench joins the PHY interface, the timing engine, the sequencer and the issue stage of one channel, and plays the refresh engine on the maintenance port. A retraining request in power-down with rows open, or in the first cycle of the power-down entry, must be followed by exactly the rest of the entry, a PDX, a PREA and the acknowledge, and an update request by the same without the PREA. Every acknowledge must come within the window computed from the commands on the slots (Interface, Update and retraining), also with a REFPB or REFAB issued in the window's first cycle or in progress then, and with the debt at the postpone limit at the request. Two overruns planted in the bench, which holds the timing engine busy for the update arbiter, must each stop the simulation by ``upd_window_a`` in the first cycle after the window
   * - Registers and counters
     - ``dv/unit/regs``
     - Register file model built from the register map. Every word below 0x2000 that the map leaves unmapped, 0xFFFC, and the offsets of CTRL and the first counter of channel 0 with one of address bits 13 to 15 set must return PSLVERR on a read and on a write, and the writes must change no register
   * - Primitives
     - ``dv/unit/prim``
     - One model per primitive
   * - Inline ECC codec
     - ``dv/unit/ecc``
     - The (72,64) code built from its definition (``ecc_code.py``), every single and double error of chosen words, random errors, poison, the bypass, reset mid-stream
   * - ECC cache
     - ``dv/unit/ecc_cache``
     - Tags, recency, pins and check bytes of the 16 lines, a stand-in read queue that follows the broadcasts, a device whose check pieces are copied at every RD's issue, and the in-order FIFO at ratios 16, 8 and 4. The queue entries' check-ready bits and lines, and stage 2's result, must equal a lookup of the model's tags in every cycle.
   * - ECC read side
     - ``dv/unit/ecc_read``
     - The Python codec of the ECC unit tests and a device of 24 ECC groups whose check bytes are mostly valid and sometimes one or two bits off or poisoned. The test plays the scheduler and the PHY with data RDs carrying random one- and two-bit errors, check RDs, check WRs, MRRs and cache flushes, at ratios 16, 8 and 4. Every data RD is decoded against the check bytes that the device holds at its issue, and each return line, its owner, data, error bit and error events are compared with the model, as are the ECC counters after random snapshot and clear pulses. With ECC off, random ECC fields on the slots must leave the return lines unchanged and in the cycle of their last read data.
   * - Read queue with ECC
     - ``dv/unit/ecc_rdq``
     - The queues and ``ydm_ecc_read`` together, with the test as scheduler and in-order FIFO. Every cycle, each queued read must have check-ready exactly when the model's tags hold its group, and then name that line, and every data RD must carry it. Directed cases put a read in insertion while a check RD of another group takes its line, and a second read of a group in each cycle around that group's check RD, and a read that waits while RDs in flight pin all 16 lines. Random reads of 24 groups follow, and a run with ECC off.
   * - ECC zero fill
     - ``dv/unit/ecc_zero``
     - The fill stream through the port arbiter, with a stand-in write queue that holds each piece in the two insertion stages before it counts, frees pieces at random, in bursts of eight and after long stalls, and empties itself before the last piece of one fill. Every piece must be a full write to the next location of the fill order, and the fill must end in the cycle after the last piece has left the queue. A port write waiting during the fill is granted only after it, ECC off or zero rows start no fill, and row counts above 2^18 are limited.
   * - ECC check bytes of writes
     - ``dv/unit/ecc_wcheck``
     - The code of the ECC model and a store of check bytes, written words and poisoned words per slot. Lines with whole, empty and partial words, merges and poison are gathered by check WRs of up to eight writes with and without an armed injection, and every enabled byte and the injection flag are compared with the model

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``test_init_traffic``
     - Initialization from the sequence table, then mixed traffic
   * - ``test_bursts``
     - Every burst type, size, length class and alignment from every port to every channel
   * - ``test_random_mixed``
     - Random mixed traffic on every port of both builds, with backpressure
   * - ``test_random_settings[closed_no_fast_act]``, ``test_random_settings[open_short_age]``
     - ``test_random_mixed`` on the small build with the closed page policy and ``FAST_ACT_EN`` clear, and with the open page policy, an age cap of 64 cycles and write watermarks of 6 and 2 with a batch of 2
   * - ``test_same_address``
     - Forward, hold, merge, WAR and WAW across ports, including a read that hits a partially masked queued write
   * - ``test_forward_sources``
     - On the large build two ports write one block of channel 0 in each of 16 rounds with their AWs together, so the order of the two writes stays open at the ports, and a third port reads the block after each write arrives while a fourth keeps reads queued on other banks. The reads are served by forwards (28 of 32), and each must show the two writes whole
   * - ``test_dr1_window`` to ``test_dr6_first_cycle``
     - The design review cases DR1 to DR6 (``doc/design_review.rst``)
   * - ``test_static_registers``
     - Static settings written in and out of the configuration state
   * - ``test_register_sweep[build]``
     - PSLVERR and reset value of every word below 0x1800 and of a set above it, byte addresses, and unmapped writes with no effect, in the configuration state
   * - ``test_errors``
     - DECERR, SLVERR and exclusive accesses
   * - ``test_reset_mid_traffic``
     - Reset asserted in mid-traffic and with bursts half accepted, and an access in the first cycle after reset
   * - ``test_errors_backpressure``
     - ``test_errors`` with random RREADY and BREADY low cycles and W gaps on every port
   * - ``test_reset_mid_init``
     - Reset asserted while the initialization sequence runs, after every channel has issued its first mode-register write, with reads waiting at every port. Bursts and an APB read of ``STATUS`` are presented from the first cycle after reset, and a second initialization must complete and carry traffic.
   * - ``test_reset_mid_switch[build]``
     - A switch to point 1 under traffic with backpressure, and reset asserted once every channel has issued a mode-register write of the switch, before the frequency handshake. Bursts and an APB read of ``STATUS`` are presented from the first cycle after reset. The controller must be back in the configuration state at point 0, and it initializes again and carries traffic.
   * - ``test_switch_full_queues``
     - Operating-point switch with full write queues and the refresh debt at its limit on the large build. The switch is requested as the first channel's PHY update ends, with the debt of every channel at or above the postpone limit (9 to 11 against 8). It reports the switch time beyond drain and PHY lock of every channel, with the drain taken to end at the last RD or WR
   * - ``test_switch_full_queues_after_hold``
     - As ``test_switch_full_queues`` with the switch requested later, once the update's excess has been repaid on most channels. This was the request time of the earlier test, in which a drained channel waited at the join with its refresh engine quiet
   * - ``test_switch_long_drain``
     - A switch on the large build in which channel 1 drains about 1,900 cycles after the others, because its write queue holds writes to one bank, each to its own row. The other channels wait at the join with the debt near the limit of 16. The test checks the debt while they wait, that no refresh is pulled in at the join, the refresh still running at the release, and the switch time
   * - ``test_switch_reads_in_flight[build]``
     - Ten switches with the shortest switch program (``OP_JOIN`` right after ``OP_DRAIN``, then ``OP_PREA``, ``OP_LOAD`` and ``OP_FREQ`` with no waits). Before each switch every port sends random bursts, 90% reads, over 256 KB and three open rows per channel, the queues are left to empty for 100 cycles, and row-hit reads to those rows are queued as the switch is requested. The drain then ends with a RD whose data is still due when the load step runs, and the reference model and the device model check that it is taken at the ratio and read latency of its RD. In at least half of the switches the last channel to drain must leave read data due after its PREA
   * - ``test_phy_read_delay[build]``
     - The PHY returns read data 2 cycles after RL. A 64-byte write and a read of it right after initialization, then 40 random bursts per port
   * - ``test_phy_read_delay_switch``
     - ``test_switch_reads_in_flight`` on the small build with six switches and read data 6 cycles after RL. No frequency request may be raised while read data is still due at the PHY
   * - ``test_phy_read_delay_power``
     - Single reads 150 cycles apart on the small build, with power-down and then self-refresh after one idle cycle and read data 16 cycles after RL. No PDE or SRE may be issued while read data is still due at the PHY, and at least four of each must follow a read
   * - ``test_switch_paydown[build]``, ``test_switch_hold_paydown``, ``test_switch_paydown_all_bank``
     - A switch to point 1 at the reset refresh settings and the recommended scheduler settings, with a PHY lock of 300 cycles. Random 64-byte accesses, 60% writes, fill the queues during a PHY update of 36 tREFIpb. The first port of every channel sends only to that channel and offers no read while its reads are at the driver's limit, so every write queue is full by construction. The switch is requested once the repayment REFAB after it has issued, with the debt at least 12 credits above ``PAYDOWN_THRESHOLD`` (4). The switch program places ``OP_JOIN`` right after ``OP_DRAIN``, or after ``OP_HOLD`` in ``test_switch_hold_paydown``, and ``test_switch_paydown_all_bank`` runs the large build in all-bank refresh. The switch time must be at most 150 cycles beyond the drain and the PHY lock
   * - ``test_switch_paydown_low_limit``
     - As ``test_switch_paydown_all_bank`` at a postpone limit of 8 and a ``PAYDOWN_THRESHOLD`` of 0. The repayment of the hold takes more than one REFAB, and the switch is requested between them. A REFAB then falls due only at the urgent threshold of 5, so a drain step that waited for the debt after the last RD or WR would hold the switch until that REFAB. The switch time must be at most 150 cycles beyond the drain and the PHY lock, and the debt counted from the commands must stay within the limit plus the 36 credits of the hold. Run on the rtl/ tree of ``46496ff``, whose drain step waited for the debt, it fails because every channel issues a REFAB 454 cycles after the last WR and the switch takes 633 cycles
   * - ``test_dr19_update_retrain``, ``test_dr19_held_switch_update``, ``test_dr19_held_switch_short_window``
     - On the small build, an update that ends 8 credits above the limit followed at once by a retraining request and another update, and a held switch whose PHY lock alone takes the debt past the limit, with an update requested during the lock (``UPD_WINDOW`` 512 and 128). At every grant and frequency request the debt counted from the commands must be below the limit with no refresh running, the repayment must meet its stated cycle, and each grant must come within the stated window
   * - ``test_dr21_switch_after_self_refresh``, ``test_dr21_switch_after_self_refresh_release``, ``test_dr21_switch_after_self_refresh_paydown``
     - On the large build channel 0 leaves self-refresh for a switch with empty queues and waits about 4,000 cycles at the join while channel 1 drains, with the debt reaching the point where a REFAB falls due. A REFAB must fall due at the join of channel 0, at a debt counted from the commands of 13 (the urgent threshold) or more. In the release variant that REFAB must still run when the join releases, and the 27 reads queued on channel 1 place it 63 cycles before the release, within tRFCab (135 cycles). The other variant sets ``PAYDOWN_THRESHOLD`` to 4, which has no effect. The switch time is held to 150 cycles beyond drain and PHY lock
   * - ``test_switch_full_queues_in_hold[build]``
     - As ``test_switch_full_queues`` and with its traffic, on both builds, with the switch requested while the PHY update still holds the command bus, once the debt read from the counters of every channel has reached the postpone limit. No write or refresh can issue before the sequence starts, so both conditions hold in the cycle in which it starts. The refresh debt peak through the switch must stay within the postpone limit plus the credits of the hold. The drain step ends once the queues are empty, whatever the debt. As the specification defines the switch time, the drain ends with the last RD or WR, and the time from the last refresh of the drain is reported beside it.
   * - ``test_reset_in_traffic[build]``, ``test_reset_in_power_down``, ``test_reset_in_self_refresh``, ``test_reset_in_switch[build]``
     - Reset asserted under random traffic with backpressure, with every channel in power-down, with every channel in self-refresh, and during the frequency handshake of a switch from point 1 to point 2. A write and a read of one piece wait at the ports from the first cycle after reset and are checked against the reference model. After reset the APB read started in reset completes at once, every register reads its reset value (``STATUS`` and ``CHAN_STATUS`` as the clock and reset section gives them), no AXI handshake or command comes before the next initialization, the PHY point and ratio outputs are 0 in reset, and that initialization presents point 0 with the ratio of set 0 at ``phy_init_start_o``. Every channel then reads ``INIT_DONE`` 1, ``POWER`` 0 and ``POINT`` 0, and the device model checks the traffic that follows against set 0.
   * - ``test_address_map_fields[build]``
     - Four address maps on the large build and three on the small build, programmed in turn after ``CTRL.DRAIN``, with every field away from its reset position in one of them and every bank index bit hashed in one and not in another. The memory size is raised so that every row and column bit is reached. For each map a write and then a read of 24 random pieces must reach the channel, bank, row and column that the test computes from the programmed fields, taken from the WR and RD commands and the ACT before them.
   * - ``test_switch_ignored[build]``
     - A switch requested during initialization and one requested during a switch to point 1 under traffic. Each must set ``STATUS.SWITCH_IGNORED`` in time for the next APB access, and ``IRQ_STATUS.SWITCH_IGNORED`` (with ``irq_o``), and leave ``CHAN_STATUS.SWITCH_IGNORED`` clear. The running sequence ends at its own point, with the mode-register writes of one sequence and no frequency handshake to the ignored point. The flag clears by W1C, and a later switch to the ignored point runs.
   * - ``test_temp_reads_overlap``
     - ``TEMP_INTERVAL`` of 8 cycles, shorter than the data return of an MRR, so most temperature reads skip the data of the one before. Every read returns a value that asks for a derating shift of 1, and from the first read that keeps its data the REFPB count must reach three quarters of the derated credits and stay within them plus the postpone and pull-in limits. The test does not tell a skipped value from a kept one.
   * - ``test_temp_derate_steps``
     - Temperature values that raise and lower the derating shift, and one change of value that keeps it, with power-down between traffic bursts. Temperature reads are ``TEMP_INTERVAL`` apart within 200 cycles unless a power-down lies between them, each phase issues at least three quarters of its derated REFPB credits, and a phase after a step down at most its credits plus the postpone and pull-in limits.
   * - ``test_partial_masked_read``
     - Reads that arrive while a write with a partial byte mask is queued, inside, across and outside its written bytes and over the whole piece, from both ports, with a second partial write chained behind the first
   * - ``test_refresh_meets_row_hits``
     - A row-hit stream to one bank whose refresh is postponed until it is urgent. The urgent refresh must cut into the stream with the debt from the command log at the urgent threshold.
   * - ``test_update_mid_switch[step]``, ``test_update_mid_switch_large[step]``
     - A PHY update request raised on channel 0 in one step of a switch under full queues (``drain``, ``precharge``, ``mode_registers``, ``frequency``, ``load``), granted within ``UPD_WINDOW`` (128 in the test) of the end of the switch, taken as the rise of ``irq_o`` on SWITCH_DONE
   * - ``test_reset_half_accepted``
     - Reset asserted while write bursts have part of their W beats accepted and read bursts part of their R beats, with bursts and an APB read presented from the first cycle after reset
   * - ``test_update_at_refresh_limit``
     - PHY update request with refresh debt at the postpone limit, followed at once by a second update and a retraining request
   * - ``test_counters_snapshot``
     - Every counter of every channel against the device model's command log, the update grants and the stimulus, over windows whose snapshots fall in mid-traffic, and with a known set of reads and writes held in the queues by an update grant for occupancy, peaks, the clear and a snapshot written together with a clear
   * - ``test_power_wake``
     - Reads arriving in power-down, in self-refresh and during an update grant
   * - ``test_retrain_in_power_down_open_rows``, ``test_update_in_power_down_closed``
     - Per-bank refresh and temperature reads on, ``UPD_WINDOW`` 512. A retraining request is raised in power-down entered with rows open in banks 3 and 7 (open page policy), and in the second test an update and then a retraining request are each raised in power-down with every bank closed. PDX must be the first command after each request and every open bank must be closed before the retraining acknowledge. The PHY model counts the window from tXP after the PDX and fails an acknowledge raised in power-down
   * - ``test_update_refresh_at_request``, ``test_update_refresh_all_bank_at_request``
     - Update and retraining requests on an idle channel with ``UPD_WINDOW`` 64, shorter than tRFCpb and tRFCab, each raised one cycle before, in the cycle of, or two cycles before the REFPB (REFAB in the all-bank test) that the refreshes before it predict. The PHY model allows the rest of a refresh running in the window's first cycle or issued in it, and at least one acknowledge must come later than ``UPD_WINDOW`` after its request
   * - ``test_qos_aging``
     - Five ports at QoS 15 keep both queues of channel 0 full while a port at QoS 0 keeps one read and one write in flight (``AGE_LIMIT`` 64, ``AGE_CAP`` 512). A write has arrived in its queue by its B handshake, so every WR must follow its B within D + S, the queue term of the specification's aging bound. The waits of the QoS 0 port at the arbiter (AW to B) and from AR to RD are reported, and the environment holds every request to the port bounds
   * - ``test_return_path_stall``
     - Port 0 holds RREADY low for about 3,900 cycles with reads up to its return-buffer quota (16 lines) in every channel, while ports 1 to 5 stream reads through the same channels. Their R beats per cycle must reach at least 90% of what they reach with port 0 idle, and port 0's data is checked once RREADY rises.
   * - ``test_power_idle_refresh``
     - Power-down on its idle timer with refresh running and refreshes issued from power-down, then an AR and an AW each presented in the first cycle after a PDE and after an SRE
   * - ``test_power_hold_probe``, ``test_power_hold_probe_pde_after_hold``, ``test_power_hold_probe_pde_at_limit``, ``test_power_hold_probe_repaid_per_bank``, ``test_power_hold_probe_repaid_all_bank``
     - Power-down and self-refresh on short idle timers (``PD_IDLE`` 4 to 96, ``SR_IDLE`` 150 to 1,500, self-refresh in four runs of five), per-bank or all-bank refresh, temperature reads and calibration, and bursts of random traffic from both ports with idle gaps of up to 3,000 cycles, all drawn from the seed (``PowerHoldProbe``). The postpone limit (8 to 56), the pull-in limit, ``FALLBACK_CYCLES`` (0, 256, 1,024 or 4,096), the derating table (shift 0 or 1), ``UPD_WINDOW`` (192 to 1,024) and the longest hold (2 to 60 tREFIpb, inside the headroom) are drawn too. 10 to 20 update and retraining requests of 1 to 40 cycles, 60 to 1,200 cycles or up to the longest hold are raised in power-down, in self-refresh, at a PDE, SRE, PDX or SRX, at a refresh credit, at the urgent threshold, in the cycle after a hold ends or in traffic. Beside the PHY model's window, the probe holds every PDE to the entry rule of Power-down and self-refresh (no refresh in progress, debt below the postpone limit). The first test runs seed 144 and the second seed 130, at which a power-down entry followed a hold with the debt above the limit before the sequencer's idle count stopped during holds. The others run seeds 108, 151 and 159, which fail (K105, K105 and K109)
   * - ``test_switch_in_self_refresh``
     - An operating-point switch requested while channel 0 is in self-refresh, on both builds. On the large build the other channels carry traffic meanwhile
   * - ``test_refresh_before_init``
     - ``REF_CTRL.ENABLE`` written long before ``CTRL.INIT``. The refresh debt and its peak are at most two credits after initialization, and no channel runs ahead of its credits by more than the pull-in limit
   * - ``test_temp_derating``
     - The device model answers the periodic temperature MRR with values that change over time, and checks every bank's refresh against the derated window and count from the MRR that returns a new value. The test also checks that the temperature reads are ``TEMP_INTERVAL`` apart within 200 cycles and that each derated phase issues at least three quarters of its REFPB credits
   * - ``test_periodic_calibration``
     - Periodic calibration under random traffic. The MPC opcode comes from the sequence table, and consecutive calibrations are ``CAL_INTERVAL`` apart within 200 cycles
   * - ``test_points_traffic``
     - Random mixed traffic with backpressure at each operating point in turn (ratios 16, 8, 8 and 4), over blocks shared by every point
   * - ``test_switch_storm``
     - 24 operating-point switches in a row, requested at random times and cycling through all four points, under random traffic on every port of both builds
   * - ``test_page_timeout[build]``
     - Adaptive page policy with ``PAGE_TIMEOUT_MAX`` lowered to ``PAGE_TIMEOUT`` (16), refresh off. One access to each bank of every channel and a stream of eight row hits to bank 0, 8 cycles apart. Every row must close no earlier than ``PAGE_TIMEOUT_MIN`` idle cycles and no later than ``PAGE_TIMEOUT_MAX`` idle cycles after its last access, and the stream must stay in one row.
   * - ``test_page_adaptive``
     - Adaptive page policy at the reset values, three rounds of the same stimulus. The first row of a bank, with one access and no history, must close between ``PAGE_TIMEOUT`` and ``PAGE_TIMEOUT`` + 6 idle cycles after its last access, and every other row between ``PAGE_TIMEOUT_MIN`` and ``PAGE_TIMEOUT_MAX`` + 6. In these two tests the earliest close is counted from the ACT or the last row hit and the latest from the last CAS, because the specification does not say whether the first CAS after the ACT restarts the idle time.
   * - ``test_page_idle_from_cas``
     - As ``test_page_adaptive``, with the idle time counted from every CAS, the first CAS after the ACT included
   * - ``test_page_timeout_set[short]``, ``test_page_timeout_set[long]``
     - As ``test_page_timeout``, with ``PAGE_TIMEOUT``, ``PAGE_TIMEOUT_MIN`` and ``PAGE_TIMEOUT_MAX`` all set to 24 or to 200 in the configuration state
   * - ``test_page_closed``, ``test_page_open``
     - The same stimulus with the closed policy, where every row must close within 6 cycles of the first PRE that the timing set allows, and with the open policy, where no row may close for 2,000 idle cycles
   * - ``test_refresh_all_bank[build]``
     - ``REF_CTRL.PER_BANK`` clear under random traffic with backpressure. Only REFAB follows initialization, and sixteen credits per REFAB keep within the postpone and pull-in limits of the credits earned, one REFAB of slack each way.
   * - ``test_refresh_timing_sets[point]``
     - Checks for each project timing set that per-bank refresh meets the specification's constraint (``8 * tPBR2PBR <= 7 * R``) at the derating shifts that the per-bank tests use, that refresh of any kind keeps up through shift 2, and that the hold headroom covers the longest PHY hold
   * - ``test_refresh_per_bank_constraint``
     - Per-bank refresh at derating shift 2, where the top point's set breaks the per-bank constraint. Only REFABs may follow, the device model's window check must pass, and per-bank refresh must return once the derating falls back to shift 0
   * - ``test_refresh_derate_fall``
     - Per-bank refresh with the temperature read every 300 to 420 cycles, while the temperature value changes every 300 to 1,200 cycles between 1, whose table entry (shift 2 or 3, chosen by the seed) breaks the per-bank constraint, and 0 or 2 (shifts 0 and 1). Both ports send one-piece reads and writes to fresh blocks of every bank for 14,000 cycles, so a fall of the derating can come after the PREA of an all-bank refresh. Whenever a REFPB follows another REFPB with no temperature read, calibration command or REFAB between them, an ACT, RD or WR must have issued between the two while a read and a write to other banks were queued across the gap (a read from 8 cycles after its AR handshake, a write from its B handshake). The check runs as the commands issue. The progress audit of every tracked write and the aging check run as well
   * - ``test_refresh_derate_during_urgent``
     - Per-bank refresh at derating shift 1 with random reads and writes over every bank. In six rounds a PHY update holds the command bus until the debt is near the urgent threshold U (22), and the temperature read that falls due in the hold asks for shift 2, at which the per-bank constraint fails. In most rounds its data arrives while an urgent REFPB waits for tPBR2PBR with its bank closed. The debt checker, the device model, the progress audit of every tracked write and the aging check run throughout. No REFPB may issue later than D_ref after the new shift is in force, and from the end of the hold to the first REFAB every refresh must follow the one before within 135 cycles (tRFCab, the larger step of the two modes), plus M for each temperature read between. The time to the REFAB, the cycles without an ACT on the channel before and across it, and the wait for the next ACT of every bank closed before the rise with a piece queued to it are recorded (K91).
   * - ``test_refresh_rounds_fallback_off``
     - The rounds of ``test_refresh_rounds_after_repayment`` at seed 54 of ``RefreshRoundsDrawn``, with a postpone limit of 28, no pull-in, ``FALLBACK_CYCLES`` 0 and 7 REFPBs a round, so that each hold is repaid by per-bank refreshes. The debt checker must find the debt at or below the postpone limit from the last refresh of each repayment on
   * - ``test_refresh_derate_fall_limit36``
     - The check of ``test_refresh_derate_fall`` at seed 39 with a postpone limit of 36 and the temperature value changing every 100 to 1,200 cycles (``RefreshDerateFallDrawn``)
   * - ``test_refresh_rounds_after_repayment``
     - Per-bank refresh at the reset limits (postpone limit 32, ``FALLBACK_CYCLES`` 4,096) with random traffic from both ports to banks 14 and 15, so that the other banks are the idle ones. In each of 16 rounds a PHY update is requested once 14 REFPBs have issued since the last REFAB, and it holds the command bus until the debt is 8 credits above the postpone limit, so a repayment REFAB cuts each round of REFPBs short. Every bank must keep the count rule of Refresh (at least ``floor((k - 1) / 16) - 8`` refreshes after ``k`` whole tREFIpb), which the device model checks in every cycle and the test checks again from the command log after each repayment
   * - ``test_refresh_rounds_long_holds``
     - Per-bank refresh with ``FALLBACK_CYCLES`` 0, a postpone limit of 12 and a pull-in limit of 8, under random traffic from both ports over every bank. Twelve times over, 200 to 2,500 cycles after the debt is back below the limit, a PHY update or retraining request holds the command bus for 14 to 60 tREFIpb, inside the hold headroom of 116, and the excess is repaid by urgent REFPBs. At least four holds must take every bank more than 28 tREFIpb (the postpone limit and one round) without a refresh while the round owes some but not all banks. Every bank must keep the count rule of Refresh, which the device model checks in every cycle and the test again at every tREFIpb from the command log, and the rounds checker must find no REFPB to a bank that the current round has already refreshed while other banks are still owed theirs (Registers, Refresh). The smallest count margin, the banks owed at each hold and the refreshes of every bank after each repayment are recorded
   * - ``test_refresh_pull_in``
     - Traffic and then three tREFI of idle time with a pull-in limit of 8. At least one REFPB must run ahead of its credit, and none by more than the limit.
   * - ``test_refresh_fallback[on]``, ``test_refresh_fallback[off]``
     - A PHY update holds the command bus until the debt has been at the postpone limit (16) for six tREFIpb. With ``FALLBACK_CYCLES`` of two tREFIpb a REFAB must follow within four tREFIpb of the end of the hold, and with the fallback disabled no REFAB may follow initialization.
   * - ``test_refresh_limit_per_bank[build]``, ``test_refresh_limit_per_bank_high``, ``test_refresh_limit_per_bank_lowest``, ``test_refresh_limit_fallback``
     - Per-bank refresh at point 0 with the temperature read returning derating shift 1 (R of 58 cycles), the highest at which the per-bank constraint holds. Every port streams single-piece reads and writes (three in ten) to one row of every bank of every channel, with a share of misses to other rows, so a refresh at the limit meets tWR, tRAS and turnarounds of its bank. Temperature reads and calibration commands both fall due every 397 cycles, whose phase to the credits moves by 49 cycles each time. The postpone limit is 6, one above G (5 at that derating), 63 with nearly all pieces on six banks of the channel so that the debt climbs there, and 1 with no pull-in, where the checker holds the debt to U + G, once with the traffic of a run in which a temperature read and a calibration command met a refresh at the limit and once with the all-bank fallback after 16 cycles at the limit (``test_refresh_limit_fallback``). The debt counted from the command log must never pass the limit. The first urgent refresh must issue within D_ref of the credit that brought the debt to the urgent threshold U, every further one while the debt stays at or above U within T of the one before, plus M for each temperature read or calibration command between, and at least 20 credits must bring the debt to U or above. Between two REFABs T is tRFCab. A gap between a REFPB and a REFAB, for which the specification gives no T, is counted but not checked, and waits that overlap an update or retraining hold or the repayment after it are left to the repayment check. No REFAB may take the counted debt below its floor (minus the larger of the pull-in limit and 15), and every REFAB must meet a debt of at least 16 or U, or leave it within the pull-in limit. ``CHAN_STATUS.REF_LIMIT_LOW`` of every channel is read once the derating of the test is in force and again at the end of traffic, and must be 1 exactly when the postpone limit is at or below G of the top point's set at the largest derating table entry. The number of refreshes due at the limit and their longest wait are recorded, and so is every REFPB below its floor, because a REFPB at a bank's own deadline may come at any debt. The device model checks every bank's window throughout. Each of the floor, early-REFAB and status checks was run once on an uncommitted copy with one change in the testbench and failed: a REFAB floor of minus 14 in the checker, the early-REFAB check with U + 1, and ``REF_LIMIT_LOW`` expected with G + 1, in ``test_refresh_limit_all_bank_no_pull_in``, and a follow time of 0 cycles in ``test_refresh_limit_low_run_time``.
   * - ``test_refresh_limit_all_bank[build]``, ``test_refresh_limit_all_bank_high``, ``test_refresh_limit_all_bank_low``
     - As ``test_refresh_limit_per_bank`` with ``PER_BANK`` clear and derating shift 3 (R of 14 cycles), the highest at which refresh keeps up with the top point's set, at postpone limits of 22 (one above G of 21), 63 and 4
   * - ``test_refresh_limit_constraint``
     - As ``test_refresh_limit_per_bank`` with ``PER_BANK`` set at derating shift 2, where the per-bank constraint fails and the engine refreshes all banks, at a postpone limit of 24
   * - ``test_refresh_limit_power_down``
     - As ``test_refresh_limit_per_bank`` in 20 bursts of 300 to 900 cycles with idle gaps of 400 to 1,500 cycles, and power-down after 16 idle cycles. The channel must enter power-down at least once a gap and leave it at least three times for a refresh. Across a power-down entry and its exit the debt may pass the limit by one credit, repaid by the deadline of the repayment.
   * - ``test_refresh_limit_all_bank_no_pull_in``, ``test_refresh_limit_all_bank_pull_in``
     - As ``test_refresh_limit_all_bank`` at a postpone limit of 22 (G + 1, so U is 1), in 16 bursts of 300 to 900 cycles with idle gaps of 400 to 1,500 cycles, with a pull-in limit of 0 and of 15. A REFAB can then pay down to minus 15, which is the pull-in limit in the second test, and none may be pulled in past it in the gaps.
   * - ``test_refresh_limit_fallback_repayment``
     - As ``test_refresh_limit_per_bank`` at a postpone limit of 6 (G + 1) with no pull-in, ``FALLBACK_CYCLES`` of 16 and the same bursts and gaps. Four PHY updates hold the command bus for 460 cycles each (about 8 credits), so the debt passes the limit and the excess is repaid with REFABs. Every update must be granted, and at least two repayments and two REFABs must follow.
   * - ``test_refresh_limit_low_after_reset``
     - ``CHAN_STATUS.REF_LIMIT_LOW`` is read at the first clock edge after reset and 21 cycles later, and must read 1 both times, because the active set is all zero until the first load step. After initialization with the default settings (postpone limit 32, G of 3) it must read 0.
   * - ``test_refresh_limit_low_run_time``
     - ``CHAN_STATUS.REF_LIMIT_LOW`` must read 1 from 21 cycles after reset until the first initialization has loaded a timing set. Per-bank refresh then runs under the same traffic with a postpone limit of 8, while G moves across it. The temperature reads return table index 1, whose entry is 0, and index 5 raises G without changing the refresh rate. ``TEMP_ENABLE`` is cleared and set again, entry 5 is lowered, raised to 3 and lowered, and entry 1 is raised to 2. After each write ``CHAN_STATUS.REF_LIMIT_LOW`` is read back to back, and every read that ends more than 23 cycles after the write (20 cycles and the APB access) must give the value from G of the new settings. Entry 1 is then rewritten to 0 while its shift of 2 is in force, and the bit must stay 1 until the next temperature read ends that shift and give 0 from 23 cycles after it. The debt is held to G + 1 at the largest shift of the run (22), and no REFAB may pass its floor.
   * - ``test_shadow_timing_sets``
     - Timing sets with longer core timings and read and write latencies are written for points 0 and 1 under traffic at point 0. Point 0 keeps its loaded set until a switch returns to it, and point 1 runs with the new set from the switch to it. The device and PHY models use the set that a switch loaded, so a set applied at the wrong time shows as a timing violation or as read data at the wrong cycle.
   * - ``test_write_watermarks``
     - Port 0 keeps reads queued on channel 0 while port 1 sends writes to other banks (``WR_HIGH_WM`` 12, ``WR_LOW_WM`` 4, ``MIN_BATCH`` 6, ``AGE_CAP`` 4,095). Eight writes must wait until no read is queued. With 36 writes, a write mode that starts while reads are queued must have at least ``WR_HIGH_WM`` writes accepted and not issued, issue at least ``MIN_BATCH`` writes and end with at most ``WR_LOW_WM`` + 2 writes queued. Queue counts are taken from the port handshakes and the command log, with 6 cycles allowed for intake.
   * - ``test_kept_row_bound``
     - Both ports send INCR bursts of 1 to 16 full beats over 256 KB of channel 0 for 10,000 cycles, one in five a write, with most reads on 48 hot blocks and every write on blocks that no other write uses (``WR_HIGH_WM`` 24, ``WR_LOW_WM`` 22, ``MIN_BATCH`` 1, so ``B`` is 192 cycles). A row opened for the queue of the other mode must have its RD or WR within ``B`` of its ACT (Scheduler, "Rows"), checked as the commands issue. The ACT serves the queue of the kind of every piece queued to its bank and row, and it counts as made in the mode of the last CAS before it only when a CAS of that mode also follows it before the first CAS of the other kind. Cycles in which some piece has been outstanding for ``AGE_CAP`` cycles, or the debt is at U - 1 or above, are not counted, and an urgent refresh adds tRPab + tRFCab. ACTs whose queue or mode cannot be told this way are counted and not checked. The wrapper runs seed 3
   * - ``test_qos_priority[high_first]``, ``test_qos_priority[equal]``
     - Ports 0 and 1 each keep 300 reads to channel 0 outstanding with aging off. At QoS 15 against QoS 0, port 1 may take at most 10% of the reads returned while both have a backlog, and at equal QoS between 30% and 70%.
   * - ``test_switch_storm_hold[build]``
     - ``test_switch_storm`` with 16 switches and the switch program that holds the queues instead of draining them
   * - ``test_review_*``
     - The cases R1 to R6 of the second review
   * - ``test_progress_poll_written_line``
     - A full write W to A on the small build, then both ports poll A with back-to-back reads while port 1 also reads other banks of the channel, which keeps read mode, with ``AGE_CAP`` 64. The polls are forwarded from W until it is urgent. W's WR must issue within ``AGE_CAP`` + B + S of its B handshake, and at least one poll must be answered before it.
   * - ``test_progress_alternating_overwrites``
     - On the small build port 0 writes full lines to A back to back, and port 1 writes full lines to A between them and reads other banks of the channel, for about 2,200 cycles with ``AGE_CAP`` 128, so that every write could merge into the queued one while the reads keep read mode. After every WR to A, the next one must issue within ``AGE_CAP`` + B + S of the later of that WR and the next B handshake of a write to A. Port 1 keeps one write in flight.
   * - ``test_progress_derated_hold[update]``, ``test_progress_derated_hold[retrain]``
     - Reads and writes queued on channel 0 of the small build across a 2,000-cycle PHY update or retraining at 4x refresh derating (the temperature read returns table index 2, ``DERATE2`` 2) with all-bank refresh. The device model checks every bank's derated window and count, and the progress audit checks every tracked write.
   * - ``test_progress_hold_resume[update]``, ``test_progress_hold_resume[switch]``
     - Queues kept full across a 1,500-cycle PHY update, and across a switch to point 1 that holds the queues with a 1,500-cycle PHY lock, both longer than ``AGE_CAP`` (256). The data-bus utilization, the turnarounds and the largest age at issue of the pieces issued in the 3,000 cycles after the resume are reported, and the progress audit checks every tracked write.
   * - ``test_progress_partial_write_reads``
     - Random one-piece traffic on both ports of the small build, measured over 6,000 cycles without and then with 8-byte writes each followed by a read of its block while the write is queued. Utilization and turnarounds of both windows are reported, and the progress audit checks every tracked write.
   * - ``test_hold_span[update]``, ``test_hold_span[retrain]``, ``test_hold_span_large``
     - A PHY update held for 12,000 cycles and a retraining held for 8,400 cycles on channel 0 of the small build, and the update on channel 0 of the large build. Each is longer than 8,192 cycles, the span of arrivals that sequence numbers can order. The postpone limit is 8, so the hold headroom covers up to 13,996 cycles with the top point's set at derating shift 0, and the test fails before the hold if the rule of the specification's refresh section does not allow it. When the request rises, six writes per port (four on the large build) are queued on their own banks behind reads that conflict in bank 0. Throughout the hold every port offers reads of the blocks that were written in full and full writes to its own such blocks, which would be forwarded and merged, and four partial writes to its other blocks, with up to 64 bursts outstanding per direction and up to 20,000 bursts per port if the ports accept them. Pieces may arrive during the hold, and the requests answered in it are counted. At least one AR and one AW must be accepted during the hold, and at least half of the queued blocks must have their first WR after it. The reference model checks every read, the device model and the debt checker run throughout, and every request is held to the aging bound. The controller's assertions run throughout, ``seq_span_a`` among them.
   * - ``test_progress_sweep[build-pointN-seedS]``
     - Random mixed traffic with backpressure for 10,000 cycles on the small build and 5,000 on the large build at one operating point, after a switch to it, with scheduler settings drawn from the seed: ``AGE_CAP`` of 64 or 4,095 or a log-uniform draw between them (by the seed modulo 3), both watermarks, ``MIN_BATCH``, ``PAGE_POLICY``, ``FAST_ACT_EN`` and the page timeouts. Six runs on the small build cover points 0 to 3, and three on the large build cover ratios 16, 8 and 4. Each is checked by the reference model, the progress audit and the cycle watchdog.
   * - ``test_target_*``
     - The performance targets, measured on the large build. ``test_target_random`` programs the scheduler settings that the specification recommends for bandwidth and names them in its report. It also reports the share of ACT opportunities used and, per channel from the command log, the ACTs, the CAS commands, the ACTs whose row was closed before any CAS, the turnarounds and the refreshes, and it checks that every master offers an AR or an AW in at least 95% of the window cycles, so that the stimulus does not hold the rate down. ``test_target_idle_latency`` holds every sample to RL + 14 cycles. Samples that meet a per-bank refresh at its postpone limit are reported separately and held to RL + 14 + tPBR2PBR + tRFCpb, and a maintenance command in the cycle of the AR handshake is recorded with its sample but earns no allowance. Each target test compares its figure with the requirement's target only after the end-of-test checks have passed
   * - ``test_ecc_queue_groups[build]``, ``test_ecc_queue_thrash``, ``test_ecc_queue_idle_latency``
     - Reads with ECC on, over device content that holds valid codewords everywhere, so that no write or zero fill is needed. Two ports read 12 whole groups over every channel of each build, which must take one check RD each. Two ports read 400 single pieces of 48 groups, three of them read back to back, which must return OKAY and the stored data while lines are replaced. Idle reads are held to RL + 15 cycles when their group is cached and to RL + 15 + max(tCCD_L, P) when it is not
   * - ``test_ecc_reset_values``, ``test_ecc_static_settings``
     - With ``ECC_EN`` at 0 the ECC registers read their reset values, initialization writes nothing, a piece at column 60 is ordinary memory and the ECC counters, logs and interrupt stay at zero. ECC_CTRL, ECC_FILL and ECC_INIT take writes only in the configuration state, ECC_INJECT at any time.
   * - ``test_ecc_column_decerr``, ``test_ecc_column_placement[build]``
     - Pieces mapped to columns 56 to 63 answer DECERR and reach no column. Under the recommended map every data CAS reaches the column that ``COL_POS`` and ``COLHI_POS`` give and every check CAS column ``56 + (c >> 3)`` of the same bank and row.
   * - ``test_ecc_sequential``
     - One port writes and reads 16 whole ECC groups in address order. One check RD per group, the check CASes at the device equal to ``ECC_CHECK_RDS`` and ``ECC_CHECK_WRS``, and the data CASes to ``RD_CAS`` and ``WR_CAS`` less them. Utilization and the check ratios are reported.
   * - ``test_ecc_sequential_stream``
     - One port of the large build streams sequential 64-byte reads to channel 0, and then writes, under the recommended map with refresh running. The devices start with seeded data and its code, and nothing is filled. Utilization and check ratios over 3,000 cycles of each stream are written to ``build/results/test_ecc_sequential_stream_large.json``. No target is set.
   * - ``test_ecc_partial_stream``
     - One port of the large build streams sequential 64-byte writes to channel 0 at point 0 with the reset scheduler settings and ``FILL_LINES`` of 4, each with one byte of one word not strobed, so every write needs a fill and a merge. The devices start with seeded data and its code, and nothing is filled. Data-bus utilization and fills per data WR over 4,000 cycles after a warm-up of 1,000 are taken from the counters (the stream has no reads, so the fills are ``RD_CAS`` less ``ECC_CHECK_RDS``) and from the command log, and written to ``build/results/test_ecc_partial_stream_large.json``. No target is set. The two utilization figures must agree within 0.01, and the fills and data WRs of the window may differ by at most the write queue depth, because fills run ahead of their writes. Every piece of the stream must take exactly one fill RD before its one data WR, and once the write queue is empty the device must hold every piece as the reference model does, with the code of that data in its check piece.
   * - ``test_ecc_random_traffic``
     - Six ports of the large build send uniform random 64-byte accesses, two reads per write, over the whole memory at point 0 with the scheduler settings recommended for bandwidth. The devices start with seeded data and its code, and nothing is filled. Each channel's utilization and check ratios over 3,000 cycles are written to ``build/results/test_ecc_random_large.json``. No target is set.
   * - ``test_ecc_single_bit``, ``test_ecc_double_bit``
     - A data bit and a check bit flipped at the device read back corrected with OKAY, and two bits of one word give SLVERR on every beat of the piece and zero data, while a narrow read of another word answers OKAY. Counters, log, OVERFLOW, the interrupt and its clear are checked, and corrected data is not written back.
   * - ``test_ecc_irq_timing``
     - Two data bits of a word inverted at the device of a preset code. The read answers SLVERR with zero data, and ``irq_o`` rises within 8 cycles of the last cycle of read data of the data RD at the PHY.
   * - ``test_ecc_fill_errors``
     - Errors under fills, each in its own piece: a data bit and a check bit are corrected and merged, two check bits poison the word (poison pattern at the device), and two data bits in a word that the fill does not need are not reported until a read needs the word. Two check bits under a read give SLVERR. The counters, the log (first error a fill) and the interrupt are checked.
   * - ``test_ecc_partial_writes``
     - Narrow writes inside the filled rows, some behind a whole write to the same piece, read back merged. A narrow write outside the filled rows poisons its word, which answers SLVERR and is logged as a fill until a write of the whole word (DR28).
   * - ``test_ecc_fill_states``
     - A 4-byte write to a fresh piece and a read of the piece from the other port 0 to 72 cycles later. Judged by the cycle of its AR handshake, some read must arrive before the data WR, some with the check WR pending and some within 6 cycles of the check WR. Then chains of 1-byte writes to one piece with an unaligned burst, a strobed write and a narrow INCR burst, and reads between them.
   * - ``test_ecc_whole_after_partial``
     - For each delay from 25 to 45 cycles, a fresh piece of the filled row is written from port 0 with random byte strobes that write some word in part, and the same piece is written whole that many cycles after the first AW handshake. Each round needs a fill RD and two data and check WR pairs of the piece, and ends with a read from port 1 that the reference model checks. Some whole write must arrive between the fill RD and the first data WR. The device content is compared with the reference model at the end
   * - ``test_ecc_poison_chain``
     - A word with two flipped bits is written in part twice with reads between. The first fill poisons the word and the second, from the device or forwarded, poisons it again, so every read of the word answers SLVERR until a write of the whole word (DR26).
   * - ``test_ecc_gather_race``
     - Whole writes to the eight pieces of a group, then reads, a whole write and a 4-byte write to its pieces from the other port 0 to 60 cycles later, a fresh group per delay. Judged by the cycles of their address handshakes, some read and some write must arrive with the check WR of their piece's write pending or within 6 cycles of it (DR25).
   * - ``test_ecc_group_traffic``
     - Two ports send random reads and writes, full and narrow, to the pieces of three groups with backpressure. No word decodes with an error and check RDs and check WRs are counted.
   * - ``test_ecc_cache_thrash``, ``test_ecc_read_window``
     - Reads of 24 written groups, twice, and, on devices that start with a valid code, back-to-back reads of one group's eight pieces beside reads of 20 other groups, in three rounds. Every group holds distinct data, so a read decoded against another group's line reports an error. The second pass of the thrash must miss at least 8 groups, and the window test must see a check RD replace a line (DR24).
   * - ``test_ecc_refetch_bound``
     - On channel 0 of the small build, 32 rounds in which port 0 reads 24 fresh ECC groups in rows that six banks of bank groups 1 to 3 must first precharge, and port 1 reads two fresh groups in open rows of banks 0 and 1, 16 to 47 cycles later, under the open page policy and an age cap of 64. Every group is read by one piece only, so every check RD of its group between the AR handshake and the data RD is counted for that piece. At least one read must take a second check RD, and every read is held to B_E + S from the cycle by which it is the oldest urgent entry (K95).
   * - ``test_ecc_switch[drain]``, ``test_ecc_switch[hold]``
     - A switch to point 1 requested in a cycle with check WRs and fills pending under mixed traffic that goes on at the new point. With drain nothing is pending at the frequency request, and with hold something is.
   * - ``test_ecc_refresh_limit``
     - Port 0 writes the 56 data pieces of row 0 of bank 3 whole, in order and over again, and port 1 reads pieces of the same row, at a postpone limit of 8 with no pull-in. The other banks are idle, so the engine refreshes them as their credits come and the refresh of bank 3 waits until the debt reaches the urgent threshold (5 with the top point's set). A refresh of bank 3 counts as forced when the debt counted from the command log has been at the threshold since at least 5 cycles before it. The stream runs until three refreshes of bank 3 have been forced and one of them has met a write of the bank waiting for its check WR, for at most 14,000 cycles, and the test fails unless both happened. Every forced refresh must issue within D_ref of the credit that brought the debt to the threshold, and the check WR of every waiting write must follow it. Where a waiting write is the last write of its piece, the device must hold the reference model's data and the code of that data in the check piece.
   * - ``test_ecc_update_mid_stream``
     - A PHY update requested with check WRs and fills pending, and still something pending at its acknowledge.
   * - ``test_ecc_reset_pending``
     - Reset asserted with check WRs and fills pending. After the next initialization every data and check piece of the filled rows holds zero, the log is empty and traffic reads back with no ECC error and a clean code in every piece.
   * - ``test_ecc_injection``
     - One injected check bit gives corrected reads, two give SLVERR, and ``BIT_B`` equal to ``BIT_A`` corrupts nothing. ARM clears at the check WR, and an injection armed before initialization survives the zero fill.
   * - ``test_ecc_progress``
     - Reads, whole writes and 4-byte writes on fresh pieces for 5,000 cycles with an age cap of 128. The progress audit holds every tracked write's check WR to B_E (DR27).
   * - ``test_ecc_urgent_check_wr``
     - Row-hit reads from one port keep read mode while a whole write W waits until it is urgent (age cap 128), and a write W2 to another piece of its group follows 24 to 120 cycles later. Judged at the ports, a round shows the urgent check WR when W's check WR issues at least the age cap plus 4 cycles after W's B, W2's B is at least 4 cycles before it and W2's data WR after it, and at least one round must show it (DR27). With the reads stopped, pairs of whole writes to one group arrive together, and a pair whose B handshakes both come at least 4 cycles before its first data WR must share one check WR. Every write is held to B_E.
   * - ``test_ecc_left_out_again``
     - A burst writes the eight pieces of a group whole, four writes to its pieces follow at once, and 0 to 62 cycles after the burst 60 back-to-back reads of its first piece can pin that piece's write in the cycle of a check WR. At least one write must be left out, and the ECC command check requires every left-out write to be carried by the next check WR of its group (DR25).
   * - ``test_ecc_left_out_carried``
     - 22 rounds on a fresh group each. Port 0 writes the group's eight pieces in one burst and rewrites pieces 1 to 4 at once, and from 28 to 49 cycles after the burst (one value per round) port 1 reads piece 0 back to back until the write queue holds no entry, so a read of the piece is in flight at the later check WRs of the group. Each round reports its check WRs, those with a read of the piece in flight, its left-out writes and those carried by the next check WR of the group. Every left-out write must be carried by that next check WR and is held to B_E + S from the cycle by which it is the oldest urgent entry (age cap 128). A read of the piece whose AR handshake comes in or after the cycle of the check WR that left the write out, and at least 4 cycles before the carrying check WR, takes no forward from the write, so its first R beat must come RL or more cycles after the carrying check WR. The device's data and check bytes are compared with the reference model after every round, and at least one write must be left out (DR25).
   * - ``test_ecc_write_queue_status``
     - One whole write is issued and carried on channel 0, then ports 0 and 1 read two other pieces back to back, so that a read piece is granted in most cycles. ``CHAN_STATUS.WRQ_EMPTY`` is read 32 times with the ports idle, during the reads and after them, and every read taken while no write queue entry is valid (the consistency check's view of the queue) must show it set.
   * - ``test_ecc_oldest_urgent_line``
     - A read V of a fresh group in bank 15 whose bank is refreshed between its check RD and its data RD while it is the oldest urgent entry, with check RDs of other groups in between. The postpone limit is G + 1 with no pull-in, so every refresh is urgent at the credit that brings the debt to 1, and banks 0 to 14 are idle and closed when they fall due, so bank 15 is the last bank of each round. After the REFPB of the fifteenth bank the test opens rows in banks 2 to 11 and sends V 2 to 29 cycles (one value per round) before the credit of bank 15. The age cap is 8, and once V's check RD is on the slots and V is the oldest urgent entry, port 0 reads 30 fresh groups in the open rows. A round reaches the case when a REFPB of bank 15 falls between V's check RD and data RD, V is the oldest urgent entry before that refresh ends, no other group is fetched before the cycle after the one by which V is the oldest urgent entry, and check RDs of at least 16 other groups follow. V must then issue exactly one check RD. In every round V may issue at most one check RD from the cycle by which it is the oldest urgent entry, every V is held to B_E + S, and at least one round must reach the case (DR27).

Progress audit
~~~~~~~~~~~~~~

The ``test_progress_*`` tests check the forward-progress bound of the specification (B + S, "Forward progress bound") from the port handshakes and the command log. A piece is tracked when no other piece of the test uses its 64-byte block, so its RD or WR is the only one to that block. A write has arrived by its B handshake, so it is urgent by that cycle plus ``AGE_CAP`` and the pauses of the command bus since then. It is the oldest urgent entry by the later of that cycle and the last departure of every piece whose address handshake came before its B, and its WR must follow within B + S. A write with such a piece whose departure cannot be seen is not checked this way. Every tracked write is also held to the weaker deadline of one B per entry that may be queued ahead of it, which needs no departures. S counts the cycles of PHY holds and held switches, tRPab + tRFCab for every temperature read and calibration command, and for every refresh issued with the debt from the command log at or above the urgent threshold less one, tRPab + tRFCab and the cycles since the debt reached that level, in which its request can have waited. The threshold is taken at its lowest over the timing sets and the derating table of the test. A refresh forced at a bank's own deadline with less debt is not recognized, because the specification does not state that deadline, so a test that meets one can fail where the specification allows the wait. The arrival of a read cannot be seen at the ports, so reads are held to the aging bound below, from their AR handshake.

With inline ECC on, B is replaced by B_E of the specification's "Scheduling and bounds with ECC" (432 cycles with the top point's test set and the reset values), and a write has issued when the check WR that carries it has issued, which the ECC command check below reports. A read has issued at its data RD, which is the only RD to its block's column.

Every top-level test holds every read and write to the aging bound of the specification (Scheduler, "Aging bound"), in ``dv/env/aging.py`` at the end of the test. A read must send its first R beat within (n + 1) * R + S + X cycles of its AR handshake, and a write must send B within 4 * (``AGE_LIMIT`` + 2 * ``NUM_PORTS`` + D + 8) + 4 + S + X cycles of the later of its AW handshake and its last W beat. The settings are followed from the APB writes, each at the largest value it held during the wait, and the timing values are the largest of the sets that the device models ran. S is summed over every channel. It holds the cycles from the rise of every PHY update or retraining request to the fall of its acknowledge, the cycles from PDE to tXP after PDX and from the PREA before SRE to tXSR after SRX, tRPab + tRFCab for every temperature read, calibration command, all-bank fallback and refresh counted as forced as above, and the cycles in which the counted debt was at the urgent threshold less one. X counts the cycles of the port's own R or B valid and, when L is not 0, of R held back on any port. A switch counts in X from the APB write of ``CTRL.SWITCH`` to the first ``STATUS`` read that shows ``SWITCH_BUSY`` clear, or to 8 cycles after the switch program's instructions that follow the frequency handshake, whichever comes first. The specification counts a hold from the cycle in which the request is taken, which cannot be seen at the ports, so the drain before the acknowledge and any wait before the request is taken are counted as well. ``test_aging_hold_span`` checks these spans on scripted request records. A port with ``AGE_LIMIT`` 0 during a wait has no bound, and requests dropped by a reset are not checked. The bound charges B for every queue entry, so with the test settings it is tens of thousands of cycles and more, far above the waits that the tests see, and a test's cycle watchdog stops a starved request first in most tests. The check is therefore a limit on starvation, as the specification says, and the largest wait and the smallest margin of every test are written to its log.

Inline ECC checks
~~~~~~~~~~~~~~~~~

Every top-level test with ``ECC_EN`` set attaches an ECC command check (``dv/model/ecc_commands.py``) to each device model. It sees every command, the byte mask of every WR once its data has arrived, the stored check bytes after each check WR, and the cache flushes at reset and at the start of every initialization. From the handshakes of every port it keeps the read pieces and the write pieces that write a word in part, with the channel, bank, row and column that the address map gives them, and a reset drops those in flight. A CAS to column piece 56 to 62 is a check CAS of the group ``col - 56`` of its bank and row, and any other column below 56 is a data CAS. At the end of the test, and whenever a test asks, it fails on the first of these rules that was broken:

* no RD or WR reaches column piece 63;
* a data WR enables whole words;
* a check WR enables at least one check byte, and exactly the check bytes of the words written by the data WR of every piece of its group whose data WR has issued since that piece's last check WR, except a piece that it leaves out, so it carries such writes and none other;
* a check WR leaves out at most one write, because one piece is in insertion stage 2 in a cycle and it pins or holds only the latest write to its own address, and the next check WR of the group carries that write;
* every left-out write is matched with a piece of its own, a read piece or a write piece that writes a word in part (whose fill can pin or hold), of the same channel, bank, row and column, and no piece is matched twice. The pin or hold itself cannot be seen at the ports, so the piece's cycles bound it. Its AR handshake, or for a write the later of its AW handshake and its last W beat in the piece, must be at least 4 cycles before the check WR on the PHY slots, and its first R beat, or the B of its burst plus 3 cycles, must not be before the check WR. The 4 cycles are the shortest path of the microarchitecture (Read path), in which a piece is granted in the cycle after its handshake and reaches insertion stage 2 two cycles later, and a check WR chosen in that cycle is on the slots in the next. B can leave in the cycle of the grant. The idle read's ACT, 3 cycles after the handshake, leaves from the stage 1 cycle of the same pipeline. Whether the piece met that write, and whether it was in stage 2 in exactly that cycle rather than within these bounds, is not checked;
* per group the WRs start with a data WR and hold two check WRs in a row only when the first left a write out, and per piece a data WR and the check WR that carries it alternate;
* every check byte that a check WR writes is the code of the word as the device holds it, or the poison pattern, or the code XOR a syndrome that the test injects;
* no data RD of a piece issues between its data WR and the check WR that carries it;
* a data RD follows a check RD of its group since the last cache flush;
* a second check RD of a group since the flush follows a check RD issued with 16 groups fetched since the flush, which is the only one that can replace a line, so reads of at most 16 groups issue exactly one check RD per group;
* once the write queues are empty at the end of the test, every data WR has its check WR.

A write left out of two check WRs of its group in a row fails with the cycle of the second check WR, the group, the column and data WR cycle of the write, and the cycle of the check WR that left it out first. The check keeps, for every left-out write, the check WR that carried it, which ``test_ecc_left_out_carried`` reports.

At the end of the test, with every read issued, a SNAPSHOT must show ``ECC_CHECK_RDS`` equal to the check RDs issued since the last reset, ``RD_CAS`` equal to all RDs, and ``ECC_CHECK_RDS + ECC_CACHE_HITS`` at least the data RDs. The choice among replaceable lines is free, so the check cannot tell which group lost its line and accepts a second check RD of any group after a replacement. The line of the channel's oldest urgent read may not be replaced before its data RD, but which entry is the oldest urgent one cannot be seen at the ports, so that rule is checked only where a test builds the case (``test_ecc_oldest_urgent_line``). ``dv/model/test_ecc_commands.py`` runs the check on scripted command streams and shows that it fails each rule. The consistency check then compares the check bytes of every written word with its data once the write queues are empty.

Results
-------

Figures measured by the tests below on the stated build, with the seeds of the suite.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Figure
     - Bound
     - Result
   * - ``test_qos_aging``
     - large
     - Longest wait of the QoS 0 port's writes at the arbiter (AW to B), over 81 writes. Five writes of other ports entered the channel while the worst one had aged.
     - none stated, reported only
     - 489 cycles
   * - ``test_qos_aging``
     - large
     - Longest time a write spends in the queue (B to WR), over 1,657 writes
     - D + S, with D 45,984 cycles and S 0 in this test
     - 1,081 cycles
   * - ``test_qos_aging``
     - large
     - Longest AR to first R beat, over 1,287 reads, and longest last W beat to B, over 1,657 writes
     - (n + 1) * R + S + X, at least 142,542 cycles, and 184,276 + S + X cycles
     - 1,482 and 486 cycles
   * - ``test_return_path_stall``
     - large
     - R beats per cycle of ports 1 to 5, port 0 idle and port 0 stalled with 64 reads held
     - at least 90% of the first
     - 4.0 and 4.0 (every channel's data bus full)
   * - ``test_ecc_queue_idle_latency``
     - small
     - AR handshake to first R beat of idle reads with ECC on, RL 12 and tCCD_L 4, over 23 samples with the group cached and 22 without
     - RL + 15 (cached group) and RL + 15 + max(tCCD_L, P) (check RD first)
     - 27 and 31 cycles in every sample
   * - ``test_ecc_queue_thrash``
     - small
     - Check RDs for 400 one-piece reads of 48 groups, three of them read back to back
     - between the groups and the data RDs
     - 110 check RDs, 35 groups fetched more than once
   * - ``test_ecc_sequential_stream``
     - large
     - Data-bus utilization (check CASes included) and check CASes per data CAS of sequential 64-byte reads, then writes, from one port to one channel, over 3,000 cycles each
     - none stated, reported only
     - 100% and 0.124 check RDs per data RD, 100% and 0.126 check WRs per data WR
   * - ``test_ecc_partial_stream``
     - large
     - Data-bus utilization (check CASes included) and fills per data WR of sequential 64-byte writes with one byte of one word not strobed, from one port to one channel, over 4,000 cycles (``make test``)
     - none stated, reported only
     - 34.0% and 0.990 fills per data WR (288 fills, 291 data WRs, one data WR every 13.9 cycles, median 22 cycles from fill RD to data WR, 0.247 check WRs per data WR, at ``476c005``). Before the merge step was pipelined, 34.0% and 1.004 (290 fills, 289 data WRs, median 23 cycles, at ``7f14dd7``)
   * - ``test_ecc_random_traffic``
     - large
     - Data-bus utilization (check CASes included) and check CASes per data CAS of each channel under six ports of uniform random accesses, two reads per write, over 3,000 cycles
     - none stated, reported only
     - 78.4% to 86.0%, 0.998 to 1.008 check RDs per data RD and 0.996 to 1.000 check WRs per data WR (at ``8658f0d``)
   * - ``test_ecc_refresh_limit``
     - small
     - Cycles from the credit that brought the debt to the urgent threshold to each forced refresh of the streamed bank, and the writes of the bank waiting for their check WR at it
     - D_ref, 289 cycles
     - 35, 36 and 39 cycles, with 8, 3 and 7 writes waiting (at ``7f14dd7`` and ``476c005``)
   * - ``test_ecc_irq_timing``
     - small
     - Last cycle of read data of an uncorrectable piece's data RD to the rise of ``irq_o``
     - 8 cycles
     - 2 cycles
   * - ``test_ecc_read_window``
     - small
     - Check RDs and cache hits for 84 data RDs of 21 groups in three rounds
     - none stated, reported only
     - 60 check RDs (44 of them replacing a line) and 24 cache hits
   * - ``test_ecc_refetch_bound``
     - small
     - Reads that took a second check RD of their group before their data RD, the largest number of check RDs per read, and the largest wait from the oldest-urgent cycle to the data RD, over 1,088 reads
     - B_E + S, with B_E 432 cycles
     - 19 reads refetched, all after they were urgent and none after they were the oldest urgent entry, at most 2 check RDs per read, largest wait 2 cycles, smallest margin 430 cycles
   * - ``test_ecc_left_out_carried``
     - small
     - Writes left out of a check WR over 22 rounds of back-to-back reads of a written piece, the rounds in which one was left out, the check WR that carried each, the reads that arrived while a write was left out, and the smallest margin to the oldest-urgent bound
     - carried by the next check WR of the group, no read answered from the write before it is carried, B_E + S with B_E 432 cycles
     - 17 writes left out in 17 rounds (one each), every one carried by the next check WR of its group, 41 of 42 check WRs with a read of the piece in flight, 87 reads after a left-out cycle and none answered before the carrying check WR plus RL, smallest margin 519 cycles (RTL at ``01f2987``). On the RTL before the change to carry left-out writes, 27 writes were left out and 10 of them, at delays of 38 to 47 cycles, again by the next check WR
   * - ``test_ecc_oldest_urgent_line``
     - small
     - Rounds in which V's bank was refreshed between its check RD and its data RD while V was the oldest urgent entry, with no other group fetched before that and check RDs of at least 16 other groups after it, V's check RDs in those rounds, and the largest wait of any V from the cycle by which it was the oldest urgent entry
     - one check RD, B_E + S with B_E 432 cycles
     - 6 of 28 rounds (V sent 9 to 12, 16 and 18 cycles before the credit, 18 or 19 other groups fetched), one check RD in each, largest wait 90 cycles (RTL at ``01f2987``). On the RTL before the change to keep that line, the same rounds took two check RDs
   * - ``test_update_mid_switch``
     - small and large
     - Update grant after the end of the switch, for a request in the drain, precharge, mode-register, frequency and load steps
     - 128 cycles (UPD_WINDOW)
     - granted during the drain (9 and 13 cycles after the request), and in the cycle in which the switch ends for the other four steps
   * - ``test_counters_snapshot``
     - small and large
     - Every counter of every channel against the command log and the stimulus
     - equal, refresh debt within one credit
     - equal
   * - ``test_qos_priority``
     - small
     - Share of port 1 in the read bursts returned while both ports have a backlog, at QoS 15 against 0 and at equal QoS
     - at most 10%, and 30% to 70%
     - 0% of 256 and 50% of 554
   * - ``test_progress_*`` (every test but the sweep)
     - small
     - Smallest margin of a tracked write to its oldest-urgent deadline (B is 402 cycles at ``MIN_BATCH`` 8)
     - at least 0 cycles
     - 356 cycles
   * - ``test_progress_hold_resume[update]``, ``test_progress_hold_resume[switch]``
     - small
     - Data-bus utilization, turnarounds and the largest age at issue in the 3,000 cycles after the resume (``AGE_CAP`` 256)
     - none, reported
     - 54.5%, 47 and 605 cycles after the update, 65.2%, 51 and 674 cycles after the switch
   * - ``test_progress_derated_hold[update]``, ``test_progress_derated_hold[retrain]``
     - small
     - Data-bus utilization and turnarounds in the 3,000 cycles after a 2,000-cycle hold at 4x derating, with the REFABs at or above the postpone limit among them
     - none, reported
     - 24.8% and 24 after the update, 26.2% and 24 after the retraining, 10 of 11 REFABs each
   * - ``test_progress_partial_write_reads``
     - small
     - Data-bus utilization and turnarounds over 6,000 cycles, without and with a read held on a queued 8-byte write (155 pairs)
     - none, reported
     - 62.0% and 59 without, 59.3% and 59 with
   * - ``test_hold_span[update]``, ``test_hold_span[retrain]``
     - small
     - Requests accepted at the ports while the acknowledge was high (12,001 and 8,401 cycles), and those of them answered before it fell
     - none, reported
     - 65 AR and 36 AW handshakes and 49 answered in the update hold, 67 AR, 36 AW and 51 answered in the retraining hold
   * - ``test_hold_span_large``
     - large
     - As above on channel 0, acknowledge high for 12,001 cycles
     - none, reported
     - 444 AR and 108 AW handshakes, 504 answered

``test_target_random`` measured the following per channel over its 20,116-cycle window, in its one stream (each port takes IDs 0 to 15 in turn and issues read, read, write in that order), at point 0 with tRRD of 3 cycles, with ``AGE_CAP`` 2,048, ``WR_HIGH_WM`` 46, ``WR_LOW_WM`` 30, ``MIN_BATCH`` 8, the adaptive page policy and the fast path on, on the RTL of ``46496ff``. Every channel misses the target of 65% (K101). No ACT was closed again before a CAS, and the controller held off an offered AR or AW in 81% to 92% of the window cycles at each port, so the queues, not the stimulus, set the rate.

.. list-table::
   :header-rows: 1

   * - Channel
     - Utilization
     - ACTs
     - CAS
     - ACT opportunities used
     - Turnarounds
     - Refreshes
   * - 0
     - 60.7%
     - 6,103
     - 6,103
     - 91.0%
     - 155
     - 172
   * - 1
     - 61.3%
     - 6,164
     - 6,162
     - 91.9%
     - 157
     - 171
   * - 2
     - 61.0%
     - 6,129
     - 6,130
     - 91.4%
     - 152
     - 171
   * - 3
     - 61.2%
     - 6,154
     - 6,154
     - 91.8%
     - 159
     - 172

Cover points
------------

The tests must reach each of these. The queue unit test also asserts that it hit every insertion-table row and every DR1 timing case. Each point is a set of ``cover property`` statements in ``dv/cover``, bound into the module that holds the event (immediate ``cover`` statements for the address map, which has no clock), and ``make coverage`` reports it hit only when every one of its properties was hit in some test (``dv/cover/points.csv``).

.. list-table::
   :header-rows: 1
   :widths: 6 50 44

   * - Id
     - Cover point
     - Reached by
   * - CP1
     - Every row of the insertion table
     - queue unit test, ``test_same_address``
   * - CP2
     - A read hitting a partially masked queued write
     - ``test_partial_masked_read``, ``test_same_address``
   * - CP3
     - A write picked in the same and in the previous cycle as insertion stage 2
     - queue unit test, ``test_dr1_window``
   * - CP4
     - A chained write behind a held read (R1)
     - queue unit test, ``test_review_chained_write``
   * - CP5
     - Write mode ended by an older urgent read, and kept for an urgent write
     - scheduler unit test (both), ``test_review_urgent_mode`` (the first only)
   * - CP6
     - An operating-point switch requested with full write queues and refresh debt at its limit
     - ``test_switch_full_queues_in_hold``
   * - CP7
     - A row-hit stream that meets a refresh that can no longer be postponed
     - scheduler unit test, ``test_dr5_refresh_meets_hits``, ``test_refresh_meets_row_hits``, ``test_refresh_limit_per_bank``, ``test_ecc_refresh_limit`` (with inline ECC)
   * - CP8
     - A PHY update request arriving in each step of a switch
     - ``test_update_mid_switch``
   * - CP9
     - Reset asserted with bursts half accepted
     - ``test_reset_half_accepted``, ``test_reset_mid_traffic``
   * - CP10
     - Every burst type and size, and WRAP lengths 2, 4, 8 and 16
     - port unit test, ``test_bursts``
   * - CP11
     - Ratios 16, 8 and 4
     - data path unit test, ``test_switch_full_queues``, ``test_points_traffic``, ``test_switch_storm``
   * - CP12
     - Power-down and self-refresh entry and exit
     - sequencer unit test, ``test_power_wake``, ``test_power_idle_refresh``
   * - CP13
     - Urgent refresh, pull-in, all-bank fallback
     - refresh unit test, ``test_refresh_fallback`` (urgent refresh and the fallback), ``test_refresh_pull_in``, ``test_refresh_limit_*`` (urgent refresh)
   * - CP14
     - Address map: every channel, bank-group, bank, row and column field away from its reset position, and every bank index bit with hashing on and off, each with its source bit set
     - ``test_address_map_fields`` (the channel fields on the large build only)
   * - CP15
     - A switch request ignored because a sequence is running (initialization or a switch)
     - sequencer unit test, ``test_switch_ignored``
   * - CP16
     - A temperature read that skips the data of an earlier mode-register read still in flight (a sequence's or an earlier temperature read's)
     - refresh unit test, ``test_temp_reads_overlap``
   * - CP17
     - A refresh granted while the zero fill of inline ECC initialization has pieces queued
     - ``test_ecc_zero_fill``
   * - CP18
     - A check RD, a read inserted on a cache hit, and a data RD of a read that issued no check RD of its own
     - ECC read queue unit test, ``test_ecc_sequential``, ``test_ecc_cache_thrash``, ``test_ecc_read_window``, ``test_ecc_queue_groups``
   * - CP19
     - A cache line replaced while a read of its group holds it
     - ECC read queue unit test, ``test_ecc_cache_thrash``, ``test_ecc_queue_thrash``, ``test_ecc_read_window``, ``test_ecc_random_traffic``
   * - CP20
     - A check WR carrying two or more writes, and a check-pending write of its group left out because a read pins or holds it in the same cycle (DR25)
     - queue unit test with inline ECC (both), ``test_ecc_left_out_again`` (both), ``test_ecc_gather_race`` (both), ``test_ecc_sequential`` and ``test_ecc_zero_fill`` (the first only)
   * - CP21
     - An urgent check WR issued while a write of its group can still issue its data WR (DR27)
     - queue unit test with inline ECC, ``test_ecc_urgent_check_wr``
   * - CP22
     - The zero fill of inline ECC initialization granting pieces and ending
     - zero fill unit test, ``test_ecc_zero_fill`` and every ECC test that starts with a zero fill
   * - CP23
     - Error injection applied to a check WR, with one and with two flipped bits
     - check byte store unit test, ``test_ecc_injection``
   * - CP24
     - A write waiting for its fill, a fill returned and merged into its write, and a merged word poisoned by a failed fill
     - merge unit test (all but the first), queue unit test with fills (the first), ``test_ecc_partial_writes``, ``test_ecc_poison_chain``, ``test_ecc_fill_errors`` (each all four)

The cover point of the left-out write in CP20 also counts a write of the group that is still pinned by an earlier forward. In ``test_ecc_gather_race`` (seed 1) it counts 2 while the ECC command check sees no write left out at the PHY, so the left-out write is shown at the top level by ``test_ecc_left_out_again``, in which the command check sees 13. ``test_ecc_urgent_check_wr`` reaches CP21 in each of its five urgent rounds, and ``test_ecc_left_out_again`` also counts it.

Coverage
--------

Every test model is built with Verilator line and user coverage, so the test run is also the coverage run, and each simulation writes its own ``coverage.dat``. ``make coverage`` merges the files of the last ``make test`` with ``dv/cover/report.py`` and ``verilator_coverage`` and reports the figures, each file's share, the exclusions and the cover points. Annotated sources are written to ``build/coverage/annotated``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Figure
     - What it counts
   * - Line
     - Verilator line points in ``rtl/``: every block of procedural code
   * - Branch
     - Verilator branch points in ``rtl/``: each arm of an ``if``, including the implied ``else``, and of a conditional operator
   * - Cover points
     - The ``cover property`` statements of ``dv/cover`` and of the RTL, grouped into the cover points above

A point counts once per source location, so a point that is hit in any build, instance or test is hit. Testbench harnesses and the cover binds are not counted. The target is 90% for lines and for branches, and ``make coverage`` fails below it. A cover point that is missed must have a line in ``doc/known_issues.rst`` that names it (for example "cover point CP6"), or the target fails. Exclusions are listed with their reason in ``dv/cover/waivers.csv``, one line each, and ``make coverage`` prints how many points each one removed.

Formal proof
------------

``make formal`` proves the queues and hazard tracker (``ydm_txq``) in SymbiYosys at 4 read entries, 4 write entries, 2 banks and 3 address bits. The harness ``formal/ydm_txq_fv.sv`` instantiates the unchanged RTL and limits piece addresses to column bit 0, bank bit 0 and row bit 0, so that pieces meet on one address and on one bank. Byte masks are free. ``formal/ydm_txq.sby`` holds the tasks and ``formal/run.sh`` runs them and checks their results.

The method is that of *Deductive Verification of Advanced Out-of-Order Microprocessors* (sections "Adding Shadow State", "Shadow Invariants", "Load-Store Invariants" and "Store Queue"). Shadow state is kept beside the queues and never feeds the design:

* the address of every entry and its arrival order against every other queued entry, in three order matrices that stand for the arrival tags
* the specification memory at one watched address and byte, written in arrival order, which is the shadow memory address map of the reference
* the device memory at that byte, written by each WR, and the write data buffer at that byte
* for every queued read and every pending forward, the value that the specification memory held when the read arrived.

The watched address, the watched byte and the data of every write are chosen by the solver, so a read that takes its byte from any write other than the latest one ahead of it is found. Data is one bit wide.

Environment
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Assumption
   * - Reset
     - Asserted in the first cycle only
   * - Insertion
     - At most one piece per cycle, to one of the 8 formal addresses, and only if ``rdq_ok_o`` or ``wrq_ok_o`` of the previous cycle allowed its grant
   * - Picks
     - At most one CAS per cycle, of a valid and ready entry. A write pick also needs ``wr_cas_block_o`` low.
   * - Forward engine
     - Up to two requests in flight, completed in request order after any delay
   * - Fair picks (``drain`` and ``wait`` only)
     - In every cycle with an eligible entry the pick is the oldest eligible entry of both queues, and every forward completes in the cycle after its request
   * - Age cap (``wait`` only)
     - ``SCHED_AGE.AGE_CAP`` is 4 cycles
   * - Quiet intake (``drain`` only)
     - From a free chosen cycle on, no piece is inserted

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Assertions
   * - A read is served with the bytes of the latest write accepted ahead of it
     - ``read_data_a`` (the device byte at the RD equals the predicted value), ``forward_data_a`` (the slot copied by a forward holds it), ``completion_a`` (completing the queued writes in arrival order on the device memory gives the specification memory), ``read_expect_a``, ``forward_expect_a``
   * - At most one latest write per address
     - ``latest_one_a``, ``latest_youngest_a`` (the latest mark is on the youngest queued write to the address)
   * - Dependencies point only at older entries, and every older entry to the address is a dependency
     - ``war_older_a``, ``waw_older_a``, ``hold_older_a``, ``depend_complete_a``, ``read_first_a``, ``write_first_a``, ``merge_source_a``, ``forward_source_a``, ``oldest_free_a``
   * - A dependency on an entry picked in the cycle that the new entry is decided lasts exactly one cycle, and no other dependency names an entry that has left
     - ``stale_once_a``
   * - No entry is lost or duplicated
     - ``read_once_a`` and ``write_once_a`` (every piece in stage 2 gives exactly one entry, merge or forward), ``read_free_a``, ``write_free_a``, ``merge_live_a``, ``read_kept_a`` and ``write_kept_a`` (an entry leaves only when picked), ``slot_not_read_a``, ``buffer_slot_a``
   * - Stage 1 blocked every write that stage 2 can pin or merge into, so the pick of that cycle never takes it
     - ``block_ahead_a`` (a latest write that is not refused and that the piece in stage 2 could take is blocked), ``target_blocked_a`` (a pin or merge target is in ``wr_cas_block_o``)
   * - Every entry leaves within a bound once picks are fair
     - ``drain_a`` (both queues, stage 2 and the forward engine are empty 12 cycles after intake stops), ``wait_a`` (every entry leaves within 32 cycles while pieces keep arriving, with an age cap of 4 cycles)

The other assertions of the harness tie shadow state to design state (stored addresses, order transitivity, forward pins, the stage 1 results carried into stage 2, the picks that the queues register, counts). They are proved like the properties and are what makes the induction close.

Tasks and results
~~~~~~~~~~~~~~~~~

Each task assumes only properties that an earlier task proves, so the layering is not circular. Every passing task other than ``wait`` is an unbounded proof: ``abc pdr`` or k-induction, where the depth is the induction length. ``wait`` is a bounded check from reset to the stated depth, and the ``bug`` run must fail.

.. list-table::
   :header-rows: 1
   :widths: 11 33 18 12 16 10

   * - Task
     - Proves
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``order``
     - Order, lost and duplicated entries, shadow state
     - ``abc pdr``
     - unbounded
     - pass
     - 113
   * - ``stage``
     - Stage 1 results in stage 2, slot masks, forward cover
     - ``smtbmc yices``
     - k-induction 3
     - pass
     - 5
   * - ``depend``
     - Complete dependencies, issue order of reads and writes
     - ``smtbmc bitwuzla``
     - k-induction 2
     - pass
     - 13
   * - ``data``
     - Read data, forward data, completion
     - ``smtbmc yices``
     - k-induction 3
     - pass
     - 23
   * - ``drain``
     - ``drain_a`` under fair picks
     - ``abc pdr``
     - unbounded
     - pass
     - 230
   * - ``wait``
     - ``wait_a`` under fair picks and an age cap of 4
     - ``smtbmc yices``, bounded
     - 40
     - pass (no trace to depth 40)
     - 68
   * - ``bug``
     - ``read_data_a`` and ``forward_data_a`` from reset on a copy with a deliberate test bug
     - ``smtbmc yices``, bounded
     - 12
     - fails at step 8, expected
     - 2

Times are the process times that SymbiYosys reported in one run of ``make formal`` on a shared eight-core machine. ``formal/run.sh`` runs ``drain`` beside the other tasks on a second core. That run took 15 minutes of wall time on a heavily loaded machine.

The test bug deletes the condition that no queued read matches the address from the merge rule in a copy of ``ydm_txq_ins.sv``. A read held on a partial write then returns the data of a later full write that merged into it. ``make formal`` fails if the copy cannot be made, if ``read_data_a`` does not catch it, or if any other task does not pass. An undecided task counts as a failure.

Assertions in the RTL
~~~~~~~~~~~~~~~~~~~~~

Yosys reads only single-expression assertions, so the harness restates the properties. The queue RTL carries them again as concurrent assertions on its own 32-bit arrival tags, and they run in every Verilator test with assertions on.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Concurrent assertions
   * - Read served with the latest write
     - ``rd_after_write_a``, ``fwd_latest_a``, ``merge_latest_a`` (``ydm_txq``)
   * - One latest write per address
     - ``latest_unique_a`` (``ydm_txq_wr``), ``latest_youngest_a`` (``ydm_txq``)
   * - Dependencies point at older entries
     - ``war_older_a``, ``hold_older_a``, ``wr_in_order_a`` (``ydm_txq``), ``chain_older_a`` (``ydm_txq_wr``)
   * - A dependency on an entry picked in the cycle of the decision lasts one cycle
     - ``stale_one_cycle_a`` (``ydm_txq``)
   * - No entry lost or duplicated
     - ``piece_once_a``, ``rd_kept_a``, ``wr_kept_a``, ``rd_alloc_once_a``, ``wr_alloc_once_a`` (``ydm_txq``), ``count_matches_a`` (``ydm_txq_rd``, ``ydm_txq_wr``)
   * - Progress
     - ``oldest_free_a`` (``ydm_txq``), ``oldest_unchained_a`` (``ydm_txq_wr``)
   * - Sequence number span (K11)
     - ``seq_span_a`` (``ydm_txq``), run through PHY holds longer than the span by ``test_hold_span``

The bounds of ``drain_a`` and ``wait_a`` need the fair environment, so they are checked only in the proof. Simulation checks the lemma that they rest on, that the oldest entry of both queues can always go unless it is a write with pending forward copies.

Not proved
~~~~~~~~~~

* Any size above 4 entries per queue. The large and small builds rest on the same RTL and on simulation.
* Row-hit bits, urgency (``ydm_txq_urg``), deadlines and the age cap, and the sequence numbers and age matrices that the scheduler reads.
* The write data buffer, the forward engine and the return buffer, which the harness models at the watched byte. ``ydm_wrdata`` and ``ydm_rdret`` are not part of the proof.
* That the scheduler is fair. The fair pick is an assumption, not the scheduler's policy.
* The wait bound beyond 40 cycles from reset, or at an age cap other than 4 cycles. A run of ``wait_a`` in prove mode with ``abc pdr`` had not finished after four minutes and was stopped.

Queues with inline ECC
~~~~~~~~~~~~~~~~~~~~~~

``formal/ydm_txq_ecc_fv.sv`` instantiates the unchanged ``ydm_txq`` with ``ecc_en_i`` tied high, at the same size of 4 read entries, 4 write entries, 2 banks and 3 address bits. Both columns of one bank and row fall in one ECC group, so the 8 formal addresses form 4 groups of 2 pieces and a check WR can carry two writes. Byte masks are either full or byte 0 alone, so pieces are merged, forwarded and held. A write of byte 0 alone can come with its fill read, whose need is bytes 1 to 7. The age cap is 6 cycles, so entries turn urgent within the depth. ``formal/ydm_txq_ecc.sby`` holds the tasks.

The shadow state holds the address and arrival order of every entry, as in the proof above, whether each write has issued its data WR and is fill-pending, and the write of every fill read. A write pick of an entry without it is the data WR, and a pick of an entry with it is the check WR. The harness predicts the gather of every check WR from its own state: the picked write and every other check-pending write of its group, less a write pinned by a forward in flight and the youngest write to the address of a read in insertion stage 2. Its predicted entries are the ones that leave the queue.

The environment is that of the proof above (reset, insertion against the registered room, one CAS per cycle of a ready and unblocked entry, two forwards in flight), with these additions.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Assumption
   * - Read picks
     - A read without check-ready issues its check RD, and one with it its data RD. Only the data RD takes the read out of the queue.
   * - ECC cache
     - Not modelled. The lookup result, the line-free flag, the check RD broadcasts and the evictions are free in every cycle, all on line 0, and the previous cycle's broadcast is the registered one.
   * - Check WR payload room
     - ``ecc_wr_ready_i`` is free in every cycle
   * - Fills
     - A fill comes only with a write of byte 0 alone and only if the read queue also had room. The merge step ends a fill (``fill_done_i``) at any time after its fill read has left the read queue by its data RD or its forward has completed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Assertions
   * - The check WR frees exactly the check-pending writes of its group, less a write that a read pins or holds in the same cycle (DR25), and a data WR frees nothing
     - ``gather_exact_a`` (the valid write entries equal the shadow), ``check_pending_a`` (``wr_check_o`` equals the shadow's check-pending writes), ``reads_kept_a``, ``piece_once_a``
   * - A read that matches a check-pending write is forwarded from its slot or held until its check WR
     - ``read_after_check_a`` (no data RD while an older write to its address is queued), ``forward_latest_a`` (a forward copies the youngest queued write to the address, which no check WR frees in that cycle)
   * - No merge into a write past its data WR
     - ``merge_unsent_a`` (a merge target is the youngest write to the address, has not issued its data WR and is not picked)
   * - A WAW successor waits for the check WR of its predecessor
     - ``write_after_check_a`` (no data WR while an older read, or an older write still queued, has the same address), ``pending_once_a`` (at most one check-pending write per address)
   * - A fill-pending write never issues, takes no merge and serves no forward, and a fill read orders like a read
     - ``fill_no_issue_a``, ``fill_no_merge_a``, ``fill_no_forward_a``, ``fill_pending_a`` (the queue's fill-pending bits equal the shadow), and the read assertions above, which cover fill reads as read entries that arrive just ahead of their write
   * - A write that writes a word in part takes no merge, also after its fill, and stage 1 blocks every write that stage 2 may pin or merge into
     - ``partial_no_merge_a`` (against the shadow's partial writes), ``block_ahead_a`` (the insertion check of the same name, over fills, reads and full writes)

Every task is a bounded check from reset. ``reach`` shows that the cases reach within the depth: a check WR that carries two writes (``gather_two_c``), a check-pending write of the group kept out by a read in stage 2 (``gather_kept_c``) or by a pin (``gather_pinned_c``), a forward from a check-pending write (``forward_pending_c``), a full write that becomes a new entry because its latest write is check-pending (``merge_refused_c``), a read held on a check-pending write (``held_pending_c``), a fill served by the device (``fill_device_c``) or forwarded (``fill_forward_c``), and an ended fill (``fill_done_c``). Each test bug is a one-line change in a copy of the RTL, and its task must fail on the named assertion.

.. list-table::
   :header-rows: 1
   :widths: 14 38 16 8 14 10

   * - Task
     - Checks
     - Engine
     - Depth
     - Result
     - Time (s)
   * - ``hazard``
     - Every assertion above
     - ``abc bmc3``
     - 12
     - pass (no trace to depth 12)
     - 81
   * - ``reach``
     - The nine cover points
     - ``smtbmc yices``
     - 12
     - all reached by step 7
     - 4
   * - ``keep_bug``
     - The gather ignores ``keep_i``
     - ``abc bmc3``
     - 12
     - fails at step 8 on ``gather_exact_a``, expected
     - 3
   * - ``merge_bug``
     - A full write may merge into a check-pending write
     - ``abc bmc3``
     - 12
     - fails at step 6 on ``merge_unsent_a``, expected
     - 2
   * - ``hold_bug``
     - A held read is released by the data WR of its write
     - ``abc bmc3``
     - 12
     - fails at step 7 on ``read_after_check_a``, expected
     - 3
   * - ``waw_bug``
     - A chain is released by the data WR of its predecessor
     - ``abc bmc3``
     - 12
     - fails at step 7 on ``write_after_check_a``, expected
     - 3
   * - ``fill_refuse_bug``
     - A read or fill may be forwarded from a fill-pending write
     - ``abc bmc3``
     - 12
     - fails at step 5 on ``fill_no_forward_a``, expected
     - 2
   * - ``fill_issue_bug``
     - A fill-pending write is ready
     - ``abc bmc3``
     - 12
     - fails at step 5 on ``fill_no_issue_a``, expected
     - 2

``formal/run.sh eccq`` runs ``hazard`` on one core and the other tasks one after another on a second, in 78 to 123 s of wall time on a loaded machine, and ``make formal`` runs the set after the tasks above. The time per step of the bounded check about triples with every step past 10, so the depth is held at 12. Induction does not close: k-induction of depth 4 fails on ``forward_latest_a`` and ``write_after_check_a`` from states that reset does not reach, and a run of ``hazard`` in prove mode with ``abc pdr``, before fills were added, had not finished after 15 minutes and was stopped. No property of this harness is proved beyond the depth.

The same rules run as concurrent assertions in every Verilator test with assertions on. ``rd_after_write_a``, ``wr_in_order_a`` and ``wr_kept_a`` (``ydm_txq``) count a check-pending write as queued, and ``merge_target_a``, ``merge_not_partial_a``, ``gather_left_alone_a`` and ``gather_check_pending_a`` (``ydm_txq_wr``) hold the merge and gather rules. ``fill_not_issued_a``, ``fill_not_forwarded_a`` and ``fill_not_merged_a`` in the queue unit testbench (``dv/unit/txq/tb_txq.sv``) hold the fill rules.

Not checked here:

* That no two lines of the ECC cache name one group. The harness leaves the cache free, so this rests on ``ydm_ecc_cache`` and its unit and top-level tests.
* The wait rule of the check WR and its exception for urgent writes (DR27), and any wait bound with ECC on.
* The merge step, the reserve lines and poison. The harness ends a fill at a free time after its fill read.
* Data values. The data property of the proof above is checked with ECC off only.

Inline ECC codec
~~~~~~~~~~~~~~~~

``formal/ydm_ecc_fv.sv`` drives the unchanged encoder, with ``REGISTERED`` at 0, and two decoders (one per beat) with a symbolic 512-bit piece. One watched word of the piece has zero, one or two flipped bits at symbolic, distinct positions among its 72 code bits (data bits first). The poison input is a constant pattern, so that a word is poisoned in one task and clean in another. Each task asserts that the watched word has the syndrome of its flipped columns (``syndrome_a``) and, where it has, that the decoder returns the encoded data with the right status, or reports a poisoned word as uncorrectable with syndrome ``8'h7F`` (``decode_a``). ``poison_single`` poisons the watched word and flips one symbolic bit of it, and asserts that the word is still uncorrectable. Split this way the tasks take seconds, while the decode of two flipped bits as one property had not finished after several minutes. These properties read no state, so a bounded check of depth 1 covers every cycle. ``stage`` proves by k-induction of depth 2 that the decoders present the previous cycle's decode with the beat flags of its words.

.. list-table::
   :header-rows: 1
   :widths: 20 40 16 12 12

   * - Tasks
     - Proves
     - Engine
     - Depth
     - Time (s)
   * - ``clean_w0`` to ``clean_w7``
     - A clean word decodes as itself with status clean, and a poisoned one (words 0, 2, 5, 7) as uncorrectable
     - ``smtbmc yices``
     - 1
     - under 1 each
   * - ``poison_w0`` to ``poison_w7``
     - The same with the poison pattern inverted
     - ``smtbmc yices``
     - 1
     - under 1 each
   * - ``single_w0`` to ``single_w7``
     - Any one flipped bit is corrected, with status corrected data or corrected check
     - ``smtbmc yices``
     - 1
     - 2 to 3 each
   * - ``double_w0`` to ``double_w7``
     - Any two flipped bits give status uncorrectable
     - ``smtbmc bitwuzla``
     - 1
     - 16 to 22 each
   * - ``stage``
     - Valid latency, registered data and results, beat flags
     - ``smtbmc yices``
     - k-induction 2
     - under 1
   * - ``bug``
     - ``decode_a`` on a copy of the decoder that never flips a data bit back
     - ``smtbmc yices``
     - 1
     - fails, expected

Times are the process times that SymbiYosys reported in one run of ``formal/run.sh ecc`` on a heavily loaded eight-core machine, in which that set took 2 minutes 34 seconds of wall time. The two positions of a double task are ordered (``first_i`` below ``second_i``), which covers every pair and halves the solver time. Yices took 134 to 155 seconds for each double task in an earlier run, so these tasks use bitwuzla. A poisoned word with one flipped bit is proved uncorrectable by ``poison_single``, and nothing is claimed for a poisoned word with two. The bypass with the enable low is checked in simulation and by ``bypass_a`` in the RTL.

Mutants
-------

``dv/mutants/table.csv`` holds 54 one-line faults. Thirty of them were drawn once across the units (30 at first and two more later, less M12 and M23), half in control logic. The other 24 were written by hand: M33 for the forward copies, 14 for the inline ECC units and the queue logic of inline ECC (M34 to M51, less M41, M48, M49 and M50), eight for the fixes of inline ECC (M52 to M59), and M60 for the decode of the ECC counter block. These are deliberate test bugs, applied only to a copy of the RTL. ``make mutants`` applies each to its own copy and runs the test named in its row (``dv/mutants/README.md``), a unit test folder or a single test (``test_page_adaptive`` for M26, the ECC queue unit test for M42, M43 and M51, the fill queue unit test for M46 and M47, and the decoder unit test for M44). A mutant is killed when that test fails, the testbench's cycle watchdog included. A copy that does not build or runs past the wall-clock limit is never a kill, and a row whose old text is gone from its file is reported as such. A survivor gets a new test or an equivalence proof with eqy, and at most two may be waived with a reason. The results of the current table are recorded in ``dv/mutants/README.md``. The last run of the whole table was made with ``run.py --jobs 3`` pinned to three cores of a loaded eight-core machine, after M60 was added. It killed 52 of the 54 rows in 763 s, and the two survivors (M20 and M28) change logic that reaches no output and are waived. M12, M23, M41, M48, M49 and M50 left the table when their lines were changed, and M51 makes the fault of M41 on its new line.

Debt kept through self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_review_sr_debt`` was run against a deliberate test bug that makes the controller drop its refresh debt at a self-refresh exit. The bug is a one-hunk patch of ``ydm_refresh_credit.sv``, the refresh engine's credit and debt accounting. It was applied to a copy of ``rtl/`` from the first revision that has that file, and the test was run on the copy with and without it (``YDM_RTL`` and ``YDM_BUILD`` pointing at the copy). Without the patch the test passed, and ``REFRESH_DEBT`` read 68 at the end against 68 counted from the commands. With the patch it failed, because ``REFRESH_DEBT`` read 26 against 69 counted. In both runs the channel entered self-refresh with a debt of 59. The earlier version of the test, which relied on the device model's refresh count alone, passed with the patch.

CI runs
-------

A test listed under "Failing tests" in ``doc/known_issues.rst`` is marked in ``dv/conftest.py`` as a strict expected failure that accepts exactly the failure its line states, so ``make test`` fails when such a test passes or fails in any other way. A target test raises ``TargetMissed`` only at its comparison with the requirement's figure, after every other check, and ``run_top`` carries that exception type from the cocotb results file into pytest. A simulation stopped by an RTL assertion is reported with the names of the assertions from the simulator's log (``build/sim/<build>/<test>/<pytest name>.log``). The tests of K32, K84 and K101 accept only ``TargetMissed`` and also fail outright above the worst figure listed there (29 cycles, 150 cycles without the refresh in progress at the request, and 60.67% per channel), and ``test_target_idle_latency`` also on a late sample without a REFPB of another bank in the cycle of the AR handshake. A line in that section with no stated failure in ``dv/conftest.py`` stops the collection. ``make coverage`` fails below 90% of lines or branches whatever the known-issues list holds.

``.ci/run`` runs lint and elaboration beside the tests and writes each step's wall time and CPU time (summed over its processes) to ``build/ci_times.txt``. Each test model is compiled once per run, with coverage on, and shared by the tests that use it, and the 20,000-cycle target tests run on the large build only. Verilator splits the generated functions at 300 statements and compiles them at ``-O1``, and ccache keeps the Verilator run-time objects. The last clean-clone runs of ``.ci/run`` were these, each with ``CI=true`` and an empty home directory on the same eight-core machine. The two-core run was pinned with ``taskset -c 0,1`` and made at ``5bd7626`` with nothing else running on the machine. Every step passed, with 575 tests passing and 9 expected failures, coverage at 97.2% of lines and 98.2% of branches, 97 of 97 cover properties, and 52 mutants killed and 2 waived. The six-core run, pinned with ``taskset -c 0-5``, was made at ``80ed9e3`` while ``make synth`` ran on the other cores. Every step passed, with 573 tests passing and 9 expected failures, coverage at 97.2% of lines and 98.1% of branches, 97 of 97 cover properties, and 51 mutants killed and 2 waived.

.. list-table::
   :header-rows: 1

   * - Cores
     - Lint
     - Elaboration
     - Test
     - Coverage
     - Formal
     - Mutants
     - Whole run
     - CPU time
   * - 2
     - 149 s
     - 251 s
     - 2,370 s
     - 27 s
     - 432 s
     - 1,253 s
     - 4,082 s
     - 8,215 s
   * - 6
     - 81 s
     - 179 s
     - 974 s
     - 24 s
     - 330 s
     - 351 s
     - 1,679 s
     - 7,686 s
   * - 8
     - 63 s
     - 158 s
     - 483 s
     - 19 s
     - 280 s
     - 211 s
     - 993 s
     - 5,509 s
   * - 8, heavily loaded
     - 363 s
     - 833 s
     - 2,519 s
     - 53 s
     - 666 s
     - 640 s
     - 3,878 s
     - 13,719 s
   * - 8, loaded
     - 267 s
     - 627 s
     - 1,403 s
     - 20 s
     - 323 s
     - 450 s
     - 2,196 s
     - 6,212 s

The heavily loaded eight-core run was made at ``dc449e7`` from a clean clone (CI=true, empty HOME) beside a layout run in detailed routing and a synthesis of the channel. Every step passed, with 531 tests passing, 5 expected failures and one unexpected pass (``test_ecc_left_out_again``, whose known issue was removed after that run), coverage at 97.1% of lines and 97.9% of branches, 97 of 97 cover properties, formal as expected, and 51 mutants killed and 2 waived. Later commits change documents, among them the known-issues list, which no longer marks ``test_ecc_left_out_again`` as an expected failure, and the layout settings of the write data path.

The eight-core run, not pinned, was made at ``4ce4c14``, with inline ECC built, on an otherwise idle machine. Every step passed, with 521 tests passing and 7 expected failures, coverage at 97.0% of lines and 97.9% of branches, 89 of 89 cover properties, formal as expected, and 46 mutants killed and 2 waived.

The loaded eight-core run was made at ``cfe6e92`` beside layout runs, the assembled synthesis and the gate-level check. Every step passed, with 521 tests passing and 7 expected failures, coverage at 97.0% of lines and 97.9% of branches, 89 of 89 cover properties, and 45 mutants killed, 2 waived and one row whose line had gone (M43, moved since to the gather's new line and killed alone in 16 s by ``dv/mutants/run.py --ids M43``).

The earlier runs took 25 minutes on six cores and 43 minutes on two. Lint and elaboration run beside the tests, so the whole run is about the sum of the test, coverage, formal and mutant steps.

``make test`` leaves out repeats of CI tests at other seeds, points, builds and settings, and seed sweeps of the switch rules, which ``make sweep`` runs instead (``SWEEP_ONLY`` and ``SWEEP_ONLY_FUNCTIONS`` in ``dv/conftest.py``). Each rule that they check is still checked in CI by the test named beside it. The times of the first three rows are of one run with coverage on, four tests at a time, on an eight-core machine with a load of about 11. Those of the switch sweeps and the drawn variants are of runs with at most two tests at a time beside layout runs, and give the range over their seeds.

.. list-table::
   :header-rows: 1

   * - Test run by ``make sweep``
     - Time
     - Test in CI that keeps its rule
   * - ``test_progress_sweep[small-point0-seed8]``, ``test_progress_sweep[small-point3-seed6]``
     - 19 s, 15 s
     - ``test_progress_sweep`` at seeds 3, 4, 5 and 7, which run points 0 to 3 on the small build with the smallest, the largest and a drawn age cap
   * - ``test_progress_sweep[large-point1-seed9]``, ``test_progress_sweep[large-point3-seed11]``
     - 48 s, 47 s
     - ``test_progress_sweep[large-point0-seed10]`` for random scheduler settings on the large build, the small-build runs above for points 1 to 3 under the progress audit, and ``test_switch_storm[large]`` for traffic at ratios 8 and 4 on the large build
   * - ``test_refresh_limit_per_bank[large]``
     - 183 s
     - ``test_refresh_limit_per_bank[small]``, ``test_refresh_limit_per_bank_high`` and ``test_refresh_limit_per_bank_lowest`` for the per-bank rules, ``test_refresh_limit_all_bank[large]`` for the urgent refresh deadlines on the large build, and the debt checker of every large-build test with refresh
   * - ``test_switch_delay_sweep``, small build at seeds 1 to 8 and large build at seeds 2 and 3
     - 2 to 5 s small, 12 s large
     - ``test_switch_reads_in_flight[build]`` and ``test_phy_read_delay_switch``, here with the full switch sequence, a PHY read delay of 1 to 6 cycles drawn from the seed, and power-down and self-refresh after 20 and 60 idle cycles
   * - ``test_switch_timing_sweep``, same builds and seeds
     - 2 to 5 s small, 12 s large
     - ``test_switch_delay_sweep`` with every timing set lengthened from the project's by up to half, RL by up to 6 cycles and WL by up to 3, kept self-consistent
   * - ``test_phy_read_delay_power_sweep``, seeds 1 to 8
     - 3 s
     - ``test_phy_read_delay_power`` with a read delay of 1 to 6 cycles drawn from the seed
   * - ``test_switch_paydown_sweep`` and ``test_switch_paydown_low_limit_sweep``, small build at seeds 1 to 6 and large build at seeds 2 and 3
     - 4 s small, 21 s large
     - ``test_switch_paydown[build]`` and ``test_switch_paydown_low_limit``, here with a target point of 1 to 3 and a read delay of 0 to 6 cycles drawn from the seed
   * - ``test_refresh_rounds_drawn[build-seed]``
     - 4 to 15 s, large 44 to 321 s
     - ``test_refresh_rounds_after_repayment``, with the postpone limit (8 to 56, keeping the longest hold inside the headroom), the pull-in limit, ``FALLBACK_CYCLES`` (0, 256, 1,024, 4,096 or 20,000), the REFPBs of a round (1 to 15) and the excess left by each hold (2 to 8 credits) drawn from the seed, over 10 rounds
   * - ``test_refresh_derate_fall_drawn[build-seed]``
     - 3 to 13 s, large 29 to 31 s
     - ``test_refresh_derate_fall``, with a postpone limit of 24 to 40 drawn from the seed and the temperature value changing every 100 to 1,200 cycles
   * - ``test_kept_row_bound_drawn[build-seed]``
     - 7 to 9 s
     - ``test_kept_row_bound``, with ``WR_HIGH_WM``, ``WR_LOW_WM``, ``MIN_BATCH``, the write share (10% to 40%) and the hot pool (8 to 96 blocks) drawn from the seed, and ``B`` computed from the programmed settings
   * - ``test_ecc_whole_after_partial_drawn[build-seed]``
     - 3 to 4 s, large 9 to 10 s
     - ``test_ecc_whole_after_partial``, with the 21 gaps between the partial and the whole write drawn from 1 to 60 cycles
   * - ``test_power_hold_probe_drawn[small-seed]``
     - 3 to 21 s
     - ``test_power_hold_probe`` and the four failing seeds beside it, at seeds 101 to 160

The drawn variants run seeds 11 to 40 on the small build and 41 to 43 on the large build, except the kept-row variant, whose traffic is placed on channel 0 of the small build's map and which runs on the small build only. In the derating runs the temperature value fell 278 times, and no fall came between the PREA of an all-bank refresh and its REFAB, so that case is not reached by them. In the recorded sweep run every drawn run passed except the refresh rounds at seeds 37 and 43, the two that drew ``FALLBACK_CYCLES`` 0, and the derating fall at seed 39. ``test_refresh_rounds_fallback_off`` and ``test_refresh_derate_fall_limit36`` repeat those failures in CI. Of the 60 power and hold probe runs at ``05c24b2``, 35 passed, 15 failed on a power-down entry after a hold with the debt above the postpone limit, one on an entry at the limit (K108), five by K105 and four by K109. At ``5c45420``, where the sequencer's idle count stops during holds, 44 passed and 16 failed, every one on the debt check with the debt one credit above the postpone limit, the form of K105 and K109. Seeds 114, 132 and 154, which passed before, are among the 16, and the 16 were not traced one by one. The first five rows together took 311 s of test time, so on eight cores they free about 40 s of the test step when the cores stay busy, and up to the 183 s of ``test_refresh_limit_per_bank[large]`` when it is among the last tests to finish. The other long tests are the target measurements (``test_target_random`` 170 s, ``test_target_sequential`` 156 s) and single cases, which stay in CI. The effect on the test step of ``.ci/run`` was not measured.

The times of the seed sweeps are of runs with coverage off, one or two tests at a time, at a load of about 7, and the sweeps take about 270 s of test time together.

Synthesis and layout runs
-------------------------

The large build is not synthesized in one run, because the slang frontend gives every instance a module of its own and a whole run did not reach technology mapping in 90 minutes. ``make synth`` synthesizes one channel and one port at large parameters and the top-level glue (registers, coordinator, AR address maps, reset synchronizer, with the channels and ports as black boxes). It links the three netlists into the full large build and times it with the same SDC. Every channel and port copy uses the netlist synthesized with index 0. The copies differ only in the constant that a piece's channel or port field is compared with, so the assembly is used for timing and is never simulated.

The table lists the recorded runs of ``make synth`` and ``make synth-channel``. Cells and area of the assembly and the channel are counted by ``syn/synth_report.tcl`` on the timed design, macros included.

.. list-table::
   :header-rows: 1

   * - Revision
     - Make target
     - Design
     - Cells
     - Area (µm²)
     - Worst setup slack (WC)
     - Failing endpoints
   * - ``10cf268``
     - ``make synth-channel``
     - Channel
     - 280,151
     - 41,078.7
     - -36.7 ps
     - 3
   * - ``10cf268``
     - ``make synth``
     - Large build, assembled
     - 1,499,469
     - 215,640.0
     - -37.9 ps
     - 12
   * - ``1a7a221``
     - ``make synth-channel``
     - Channel, with the quota flags selected by the grant
     - 280,513
     - 41,120.4
     - +141.0 ps
     - 0
   * - ``1a7a221``
     - ``make synth``
     - Large build, assembled
     - 1,500,917
     - 215,806.8
     - +58.7 ps
     - 0
   * - ``9070052``
     - ``make synth``
     - Large build, assembled, with the urgent refresh threshold
     - 1,504,905
     - 216,314.7
     - +55.2 ps
     - 0
   * - ``9f7a478``
     - ``make synth-channel``
     - Channel, with the urgent refresh threshold
     - 281,511
     - 41,247.5
     - +134.0 ps
     - 0
   * - ``6c1ca13``
     - ``make synth``
     - Large build, assembled
     - 1,547,666
     - 220,859.0
     - +80.2 ps
     - 0
   * - ``6c1ca13``
     - ``make synth-channel``
     - Channel
     - 292,216
     - 42,384.6
     - +101.3 ps
     - 0
   * - ``919a65c``
     - ``make synth``
     - Large build, assembled
     - 1,547,666
     - 220,859.0
     - +80.2 ps
     - 0
   * - ``919a65c``
     - ``make synth-channel``
     - Channel
     - 292,216
     - 42,384.6
     - +101.3 ps
     - 0
   * - ``41a09f8``
     - ``make synth-channel``
     - Channel, with inline ECC before the partial words
     - 478,461
     - 67,156.0
     - -114.4 ps
     - 3
   * - ``b8aa2a0``
     - ``make synth-channel``
     - Channel, with inline ECC and the write queue's count formed with and without the pick
     - 499,866
     - 69,691.8
     - -154.2 ps
     - 75
   * - ``c3cb168``
     - ``make synth-channel``
     - Channel, with inline ECC and the write queue's gather qualified by the pick's valid last
     - 499,751
     - 69,675.3
     - +155.2 ps
     - 0
   * - ``8658f0d``
     - ``make synth-channel``
     - Channel, with inline ECC and the precharge hold through initialization
     - 501,565
     - 69,804.0
     - +85.9 ps
     - 0
   * - ``8658f0d``
     - ``make synth``
     - Large build, assembled, with inline ECC
     - 2,394,686
     - 331,506.7
     - -1,351.3 ps
     - 57,111
   * - ``cfe6e92``
     - ``make synth``
     - Large build, assembled, with a copy of the ECC enable in each channel
     - 2,390,594
     - 331,453.2
     - -416.8 ps
     - 7,344
   * - ``43f1e0f``
     - ``make synth-channel``
     - Channel, with the in-order FIFO's head in a register and the fill bit carried from the RD
     - 502,944
     - 70,020.5
     - +106.6 ps
     - 0
   * - ``43f1e0f``
     - ``make synth``
     - Large build, assembled, with the in-order FIFO's head in a register and the fill bit carried from the RD
     - 2,400,202
     - 332,372.8
     - +106.6 ps
     - 0
   * - ``9515c0c``
     - ``make synth-channel``
     - Channel, adding the left-out write, the kept cache line and the pipelined merge step
     - 505,086
     - 70,339.4
     - +81.4 ps
     - 0
   * - ``9515c0c``
     - ``make synth``
     - Large build, assembled, with the channel above
     - 2,408,770
     - 333,648.3
     - +29.4 ps
     - 0

At ``41a09f8`` the channel holds the read and write sides of inline ECC and its zero fill, but not the partial words. Its three failing endpoints are bits 6 to 4 of the write queue's count (``u_txq.u_wr/count_o``), on a path from the refresh engine's request through the scheduler's write mode and pick to the count, which with ECC on subtracts every write that a check WR carries. The run needed ``SYNTH_MEMORY_MAX_BITS`` raised to 4,608 for the check WR payload FIFO. The count was then formed with and without the pick, so that the pick only selected between the two (``b8aa2a0``). By then the partial words had lengthened the scheduler's issue stage, and the write pick's valid left it about 1,500 ps after the clock. The channel missed by 154.2 ps at 75 endpoints of the write queue, the count and the valid and latest flags that a check WR clears across its group. Each of those paths decoded the pick, selected the picked entry's row of the group matrix and then cleared or counted. The pick's index comes from the CAS pick, ahead of the issue stage's decision. From ``c3cb168`` the write queue forms the gather of a check WR, the freed slot and the count from the index alone and applies the valid last, which leaves a gate and a multiplexer after it. The channel then met the clock with +155.2 ps. Its tightest path runs from the refresh request through the CAS pick into the write queue's read dependency flags (``war_o``). Both runs predate the hold of precharges through the PHY initialization handshake.

The channel at ``8658f0d``, which adds that hold, met the clock with +85.9 ps, again on the write queue's count. The first ``make synth`` run with inline ECC, at the same revision, missed by 1,351.3 ps at 57,111 endpoints, every one of them on a path from one flop of the register block, the ECC enable (``cfg_o[526]``). The glue is synthesized with the channels and ports as black boxes, so it drove the enable with one small inverter, and in the assembly that inverter met 241 loads across four channels and six ports and took 956 ps. From the enable the paths ran into every channel (to the write queue's dependency flags at -745.1 ps) and through each channel's decode stage bypass and return buffer into every port's tag table and R sequencer (-1,351.3 ps). The enable is a static setting, written only in the configuration state, so from ``cfe6e92`` each channel keeps its own registered copy. The second run then missed by 416.8 ps at 7,344 endpoints, all from a channel into the ports' tag tables and R sequencers. The worst path starts at the read pointer of the PHY interface's in-order FIFO and passes the FIFO's head select (about 450 ps), the decode stage's bypass (about 160 ps) and the return buffer's fill owner, whose select net drives 30 loads (about 660 ps in the return buffer), and then the tag table's lookup and the R sequencer's load of ``walk_q`` (1,124 ps). At release 1.0 the same path from the in-order FIFO had +100.9 ps. No path that starts or ends in the glue fails, and the worst paths between channels and from ports to channels have +126.7 ps and +102.9 ps. This is the second attempt at the clock for the large build with inline ECC, and the miss is listed in K93. A register in this path would add a cycle to every read with ECC off, so the fix is left to a head register in the in-order FIFO or a shorter fill owner select. Each run took about 30 minutes beside layout runs, and the timing of the assembly peaked at 10.7 GB resident.

From ``43f1e0f`` nothing on that path is decided after the clock edge. The in-order FIFO presents its head from a register, the return line's valid is registered a cycle ahead, nine flop copies of it select between the read fill and a forward fill in the return buffer, and a read fill carries its fill bit from the RD instead of looking its line up in the reserve (Architecture, "Read path" and "ECC partial words"). With ECC off the decode stage adds only the select on the static enable. No read gains a cycle, and ``test_target_idle_latency``, ``test_target_sequential`` and ``test_target_random`` keep their recorded figures. The channel then met the clock with +106.6 ps and the assembled large build with +106.6 ps, on the same path in both, from the refresh engine's request into the scheduler's issue stage (``prev_bank_act_q``). The worst path from a channel into the ports has +115.7 ps. It starts at the channel's copy of the ECC enable and passes the decode stage's bypass select into the R sequencer's ``walk_q``, so the enable's fan-out now sets that margin. ``make synth-channel`` took 58 minutes beside layout and test runs, 48 of them for the channel netlist. ``make synth`` then reused the channel netlist and took 5 minutes for the port, 2 for the glue and 2 to link the assembly at 6.1 GB. The first timing of the assembly was stopped by the kernel's out-of-memory killer at 13.0 GB resident beside a layout run. The timing step was then run again with ``NUM_CORES=1`` and took 15 minutes, reaching at least 13.2 GB resident.

At ``9515c0c``, which adds the left-out write, the kept cache line of the oldest urgent read, the pipelined merge step and the queue status to ``43f1e0f``, the channel met the clock with +81.4 ps and the assembly with +29.4 ps. The tightest path of each now starts at a read request (``rd_req_valid_i`` of the channel, ``s_axi_arvalid_i`` in the assembly with its 20% input budget) and runs through the fast path into the scheduler's mask of the previous cycle's ACTs (``u_sched/u_issue/prev_bank_act_q``), and the tightest path from a channel into a port has +112.5 ps. The port and glue RTL is that of ``43f1e0f``, so their netlists from that run were taken as up to date, and only the channel was synthesized again, in 77 minutes beside a layout run and a CI run. The timing of the assembly took 19 minutes.

``66759ca`` adds the load step's wait for data in flight, the PHY read delay, the refresh round across a REFAB, the all-bank block's end after a derating fall, the drain and hold steps without pay-down, the kept row of the other mode and the single rule of open merge targets. ``make synth-channel`` then gave 509,365 cells and +93.5 ps, no failing endpoint, on a path from the refresh engine's request into the write queue's count (``u_txq.u_wr/count_o``), and +93.9 ps from a read request into ``prev_bank_act_q``. It took 21 minutes beside layout and test runs. A run at ``53d10f5``, before the kept-row change, gave 506,225 cells and +93.9 ps. ``make synth`` was not run, because the port and glue RTL is that of ``9515c0c`` and the timing of the assembly needs about 13 GB, which the layout runs left no room for.

At ``46496ff`` the ECC merge step (``make pnr-ecc_merge``, 23 minutes), the read return path (``make pnr-rdret``, 32 minutes, router peak 5.5 GB) and the check WR unit at 12 write entries (``make pnr-ecc_wcheck_reduced``, 65 minutes, router peak 6.8 GB) each passed every check with ``NUM_CORES=3``, and the sequencer passed at ``ddca224`` (``make pnr-seq``, 14 minutes). The write data path's fourth attempt, with ``HOLD_SLACK_MARGIN`` 20, found 1,794 hold endpoints at clock tree synthesis and inserted 4,444 buffers. Its detailed routing was killed by the kernel at 10.4 GB and at 13.0 GB beside test builds and other layouts. Its third start from the same global route ran 44 minutes and passed every check, with +399.7 ps of setup slack at WC and +824.6 ps at BC and +42.7 ps and +15.8 ps of hold slack, and the unit's RTL is unchanged up to ``d683075``.

At ``d683075``, the RTL after the mends of the load step, the PHY read delay, the refresh round, the derating fall, the drain and hold steps, the kept row and the insertion block, the refresh engine, the timing engine, the reduced scheduler, the reduced queues, the operating-point coordinator and the PHY interface each passed every check of ``make pnr-<unit>`` (detailed routing in the table below). The first four ran side by side with ``NUM_CORES=2``, beside the gate-level check and test runs, and the reduced queues routed with ``NUM_CORES=3``. The PHY interface has 57,482 cells. Its clock tree synthesis found 5,753 hold endpoints and inserted 4,386 buffers, and its detailed routing ran alone with ``NUM_CORES=2`` for 89 minutes at a router peak of 17.7 GB. The coordinator's layout was older than the change that made ``switch_ignored_o`` follow ``switch_req_i`` in the same cycle. ``syn/layout_sources.py`` found that change and that the ECC cache's sources differ from its layout at ``209cfdf`` in the inputs that keep the line of the oldest urgent read. The ECC cache was taken to global routing at ``d683075`` and not routed (K4). ``make synth`` then linked the channel netlist of ``66759ca``, whose RTL is that of ``d683075``, with the port and glue netlists synthesized at ``d683075``. The assembly has 2,425,886 cells (120 macros) and 335,175.4 µm², and meets the clock with +42.0 ps and no failing endpoint, on a path from ``s_axi_arvalid_i`` into ``prev_bank_act_q``. The tightest paths between blocks are +93.5 ps from channel to channel, +136.8 ps from a channel into a port, +163.6 ps from port to port and +165.6 ps from a port into a channel. Its link and timing took 9 minutes.

At ``1f5fc9b``, after the mends of the urgent refresh pick and of PHY requests in power-down, the refresh engine, the sequencer and the PHY interface each passed every check of ``make pnr-<unit>`` (detailed routing in the table below). The refresh engine and the sequencer ran side by side with ``NUM_CORES=1`` beside the PHY interface's placement. The PHY interface's clock tree synthesis found 5,910 hold endpoints and inserted 4,352 buffers, and its detailed routing ran with ``NUM_CORES=3`` beside test runs and the gate-level check for 69 minutes, at a router peak of 18.8 GB. Its RTL at the current revision differs from ``1f5fc9b`` only inside the assertion block, which synthesis leaves out. ``make synth`` at ``1f5fc9b`` synthesized the channel, the port and the glue and linked them into an assembly of 2,426,538 cells (120 macros) and 335,254.8 µm², which meets the clock with +41.4 ps and no failing endpoint, on a path from ``s_axi_arvalid_i`` into ``prev_bank_act_q``. The tightest paths between blocks are +55.1 ps from channel to channel, +136.8 ps from a channel into a port, +163.6 ps from port to port and +165.6 ps from a port into a channel. The three netlists took 37 minutes and the link and timing of the assembly 7.5 minutes. ``make synth-channel`` on the same channel netlist gives 509,528 cells and +55.1 ps, on a path from the refresh engine's hold bank (``hold_bank_q``) into the write queue's count. ``5c45420`` brings the PHY interface's hold into the sequencer, which stops its idle count for the whole hold, and the sequencer passed every check of ``make pnr-seq`` again at that revision, with ``NUM_CORES=2``. ``make synth`` at ``5c45420`` gives 2,426,314 cells (120 macros), 335,243.5 µm² and +41.7 ps on the same path from ``s_axi_arvalid_i``, with the same tightest paths between blocks, and ``make synth-channel`` gives 509,472 cells and +55.1 ps on the same path as before. That run took 33 minutes beside a CI run.

``6c1ca13`` adds the refresh engine's REFAB floor, its ACT hold before an urgent REFPB and ``CHAN_STATUS.REF_LIMIT_LOW``, and the channel's arrival hold near the end of the sequence number span. Its ``make synth`` run started from cleaned netlists and took 61 minutes beside ``make gls`` and layout runs: 31 minutes for the channel netlist, 10 for the port, 2 for the glue, 2 to link the assembly and 16 for the timing of the assembly, which peaked at 9.1 GB resident. Each synthesis step runs on one core and peaks at about 1 GB (the channel), and the timing uses ``NUM_CORES=2``. ``make synth-channel`` then reused the channel netlist and took 9 minutes at 1.9 GB. The run at ``9070052`` took 66 minutes and the first run at ``10cf268`` 54 minutes. At ``9f7a478``, whose RTL differs from ``9070052`` only in a status field of the package, the sources were newer than the netlist, so ``make synth-channel`` synthesized the channel again before its report and took 40 minutes. ``919a65c``, the RTL of release 1.0, differs from ``6c1ca13`` only in the reset value of the flop behind ``CHAN_STATUS.REF_LIMIT_LOW`` in the refresh credit. Its ``make synth`` run from cleaned netlists gave the same cells, area and slack as ``6c1ca13`` and took 36 minutes with ``NUM_CORES=2`` beside two layout runs and a CI run: 22 minutes for the channel netlist, 5 for the port, 1 for the glue 1 to link the assembly at 4.1 GB resident and 7 for its timing, whose memory was not recorded. ``make synth-channel`` then reused the channel netlist and gave +101.3 ps for 292,216 cells.

At ``10cf268`` the channel failed by 36.7 ps at 3 endpoints and the assembly by 37.9 ps at 12, the same three quota flags of the return buffer in each channel. The path starts at the valid flag of insertion stage 2, which with the piece's write bit forms the write enable of the write data buffer. That net is not buffered before placement, drives the buffer's register-file macros and takes 307 ps, and it also sets the write queue's room flag. The port arbiter then forms eligibility, the QoS rank, the aged-order pick and the round robin (16 cells, 792 ps) and sends the allocating port to the return buffer, which updated that port's line count and compared it with the quota (555 ps). The return buffer now forms each port's count and quota flag with and without the allocation beside the arbitration, so the grant only selects between them. The function is unchanged, and ``test_datapath``, which checks every quota flag in every cycle against its model, passes. At ``1a7a221`` the path has +174.0 ps in the assembly.

The port arbiter's aged-order pick and the scheduler's kept change of mode are timed from and to their own registers in the unit report (``synth_groups.rpt``), because a passing path does not show in the failing table. The combinational aged-order pick lies on the path above, between the rank and the round robin. The refresh engine's lead division (``lead_*`` in ``u_credit``) and urgent threshold (``urgent_from_q``, and ``urgent_q``, where a request takes its urgency) are timed in the same way. At ``6c1ca13`` the groups have these slacks in ``make synth-channel``.

.. list-table::
   :header-rows: 1

   * - Registers
     - Flops
     - Worst path from (WC)
     - Worst path to (WC)
   * - Aged order of the port arbiter (``aged_before_q``)
     - 144
     - +987.6 ps
     - +478.2 ps
   * - Kept change of mode (``committed_q``)
     - 1
     - +1,677.1 ps
     - +1,094.1 ps
   * - CAS count of a kept change (``commit_cas_q``)
     - 6
     - +1,460.6 ps
     - +1,094.1 ps
   * - Cycle count of a kept change (``commit_run_q``)
     - 8
     - +1,389.9 ps
     - +1,094.1 ps
   * - ACT mode (``act_write_q``)
     - 1
     - +590.4 ps
     - +1,184.2 ps
   * - Mode (``write_mode_q``)
     - 1
     - +543.5 ps
     - +1,088.2 ps
   * - Lead division of the refresh credit (``lead_*``)
     - 44
     - +1,287.6 ps
     - +1,287.6 ps
   * - Urgent threshold of the refresh credit (``urgent_from_q``)
     - 7
     - +1,190.7 ps
     - +1,304.3 ps
   * - Urgency of the refresh request (``urgent_q``)
     - 1
     - +569.4 ps
     - +391.5 ps

The tightest paths at the slow corner are these.

.. list-table::
   :header-rows: 1

   * - Design
     - Path
     - Setup slack (WC)
   * - Channel, ``6c1ca13``, ``make synth-channel``
     - A port's read request through the refresh engine's hold for an idle read (4 cells, 145 ps) into the scheduler's issue stage (``rd_req_valid_i`` to ``prev_bank_cas_q``, worst path)
     - +101.3 ps
   * - Channel, ``6c1ca13``, ``make synth-channel``
     - The AR handshake of any port (``read_any_i``) into the same flops
     - +198.6 ps
   * - Large build, ``6c1ca13``, ``make synth``
     - From ``s_axi_arvalid_i`` through the glue into the same flops of every channel (worst path)
     - +80.2 ps
   * - Large build, ``6c1ca13``, ``make synth``
     - A channel's read order pointer into a port's R sequencer
     - +100.9 ps
   * - Large build, ``6c1ca13``, ``make synth``
     - Inside a channel, from insertion stage 2 valid to a line count of the return buffer (``s2_valid_q`` to ``count_q``)
     - +161.3 ps
   * - Large build, ``6c1ca13``, ``make synth``
     - From a port's W staging pointer to a line count of a channel's return buffer, the worst path from a port flop
     - +263.3 ps
   * - Channel, ``9f7a478``, ``make synth-channel``
     - From the refresh engine's request flop through its hold for an idle read and its maintenance request (5 cells, 381 ps) into the write CAS pick and the scheduler's issue stage (``req_q`` to ``prev_bank_act_q``, worst path)
     - +134.0 ps
   * - Channel, ``9f7a478``, ``make synth-channel``
     - A port's read request into the same flops (``rd_req_valid_i`` to ``prev_bank_act_q``)
     - +137.5 ps
   * - Large build, ``9070052``, ``make synth``
     - From ``s_axi_arvalid_i`` into the scheduler's issue stage (``prev_bank_act_q``, worst path)
     - +55.2 ps
   * - Large build, ``9070052``, ``make synth``
     - From the refresh engine's request into the write queue's dependency flags (``req_q`` to ``waw_o``), the tightest path inside a channel
     - +189.5 ps
   * - Channel, ``1a7a221``, ``make synth-channel``
     - A port's read request through the refresh engine's hold for an idle read into the scheduler's issue stage (``rd_req_valid_i`` to ``prev_bank_act_q``)
     - +141.0 ps
   * - Channel, ``1a7a221``, ``make synth-channel``
     - The AR handshake of any port (``read_any_i``)
     - +183.8 ps
   * - Large build, ``1a7a221``, ``make synth``
     - From ``s_axi_arvalid_i`` along the channel's path above (worst path)
     - +58.7 ps
   * - Large build, ``1a7a221``, ``make synth``
     - A channel's read order pointer into a port's R sequencer
     - +97.3 ps
   * - Large build, ``1a7a221``, ``make synth``
     - Inside a channel, from insertion stage 2 valid to the return buffer's quota flags
     - +174.0 ps

The units were laid out one at a time, two at once on the machine. ``syn/pnr_check.tcl`` fails a unit when the DRC report is missing or holds a line it does not parse, when the router's own violation count is missing or not zero, and when a corner has no timed path. The operating-point coordinator and the counters were checked before the DRC report's lines and the router's count were compared. They were laid out from earlier revisions, the coordinator before its switch-ignored flag was moved to the request cycle.

The port arbiter, the refresh engine and the sequencer were laid out again on the current RTL, after the aged-order pick of the arbiter, the repayment, join and maintenance rules of the refresh engine and the power-down entry and frequency request of the sequencer had changed. The refresh engine was laid out once more at ``a5e38ef``, after the REFAB floor, ``CHAN_STATUS.REF_LIMIT_LOW`` and the ACT hold before an urgent REFPB were added (7,527 cells, 26 minutes of detailed routing on three threads, router peak 4.6 GB). Its run after the urgent threshold, at 7,250 cells, had peaked at 4.4 GB on two threads. The read return path was laid out on the revision before its count and quota flags were formed with and without the allocation, a change of the same function that was made for the channel's timing and has not been laid out.

Units with wide ports (``ydm_pin_bound`` in ``syn/config.mk``) place a pin on every routing track of M4 and M6 on the left and right edges and of M5 and M7 on the top and bottom, where the placer's default is every second track of M4 and M5. Their dies are then sized by their cells at 30% to 40% utilization. Sized by their pins at the default spacing, the R sequencer and the read return path needed 4% to 12%, and the clock tree and the router's memory grew with the die. The R sequencer passed at 35% with its 4,550 pins on all four edges and a router peak of 4.8 GB, where at 6% the router ran out of memory at 10.5 GB and at 4% the clock tree was too long for hold on the inputs. The PHY interface passed at 40% with its 1,332 pins on all four edges, 827 of them on the bottom edge. The read return path passed at 25% with a 6 x 3 µm halo on its eight register-file macros, after an 8 x 4 µm halo at 30% left the macro placer no room for the cells. Its router peaked at 5.7 GB.

The reduced queues, the reduced scheduler and the registers passed at ``919a65c``, and the write data path at ``32c2669``, whose write data path and the package types it uses are those of ``919a65c``, after their routers had stalled or been stopped in earlier runs. Their earlier runs showed two causes, read from the global-route congestion and from the router's DRC reports, which ``DETAILED_ROUTE_ARGS`` had the router write after every pass (``-drc_report_iter_step 1``). The first was the pins. With a pin on every track of M4 and M6, the 1,636 pins on the reduced scheduler's right edge needed 21 horizontal tracks in every 0.57 µm gcell, which is the whole derated capacity of an edge gcell, so global routing overflowed there. The registers had up to 1,736 pins on one edge. These units now place their pins on every second track (``ydm_pin_tracks_*`` in ``syn/config.mk``). The second was cell density. With the pin change the reduced scheduler's router still stalled, at 12,219, 3,108 and 2,964 violations in its first three passes, and 63% of them were end-of-line rules on M2 in a block of cells left of the centre, so its cells are now padded by two sites in global placement and one in detailed placement. The write data path now has a 40% core (15,641 µm², a 133.2 µm die, where 25% gave 25,051 µm²) with 4 x 2 µm macro halos, which cut the hold buffers at clock tree synthesis from 6,645 to 2,964, and its pins also take every second track. The passing runs went as below, with ``NUM_CORES`` 8 and at most two routers at once. The reduced queues' earlier run at ``919a65c``, with pins on every track, was killed by the kernel for lack of memory 40% into its first pass with 1,202 violations, and the registers' run with pins on every track gave 8,499 and 1,312 violations in its first two passes, as at ``9f7a478``, and was stopped.

.. list-table::
   :header-rows: 1

   * - Unit
     - Violations after each pass of detailed routing
     - Detailed routing
     - Router peak
     - Hold buffers at clock tree synthesis
   * - Queues at reduced depths
     - 6,019, 688, 370, 13, 0
     - 28 min
     - 10.4 GB
     - 27
   * - Registers
     - 8,251, 1,039, 644, 17, 0
     - 30 min
     - 11.4 GB
     - 9
   * - Scheduler at reduced depths
     - 11,645, 2,546, 2,335, 75, 1, 1, 0
     - 32 min
     - 9.7 GB
     - 54
   * - Write data path
     - 7,642, 906, 571, 5, 2, 2, 0
     - 14 min
     - 12.2 GB
     - 2,964

The units of inline ECC that are modules of their own were laid out alone at their default parameters, which are those used in a channel: the decode stage of one 256-bit beat (``ydm_ecc_dec``, of which a channel holds two), the encode stage of one piece (``ydm_ecc_enc``, not yet used in a channel) and the ECC cache (``ydm_ecc_cache``). These runs used ``NUM_CORES`` 4, with at most two layouts at once. The decoder and encoder kept the flow's default detailed routing settings.

The ECC cache has 53,437 cells after synthesis, of which 8,704 are flops without reset (the 8,192 bits of its lines and the registered read data of its 64 byte-wide RAMs). It was laid out whole at the default 40% utilization (18,239.6 µm² core) with the default pin placement for its 1,361 pins. Global routing had no overflow, with M2 and M3 30.8% and 26.6% used. Its router peaked at 16.6 GB, so it cannot run beside a second router of that size on a 24 GB machine. A first routing attempt beside the tag table's router was stopped 10% into its first pass at 8.8 GB, when less than 1.5 GB of memory was left, and the run was resumed from global routing once the tag table's router had finished. The steps before detailed routing were run at ``d76ce43`` and the rest at ``209cfdf``, which adds only the tag table's output budget and timing repair margin.

.. list-table::
   :header-rows: 1

   * - Unit
     - Violations after each pass of detailed routing
     - Detailed routing
     - Router peak
     - Hold buffers at clock tree synthesis
   * - ECC decoder
     - 592, 42, 20, 0
     - 3 min
     - 2.4 GB
     - 0
   * - ECC encoder
     - 57, 7, 5, 0
     - 1 min
     - 1.8 GB
     - 0
   * - ECC cache
     - 12,362, 1,224, 509, 6, 4, 4, 0
     - 50 min
     - 16.6 GB
     - 326

The tag table passed at ``209cfdf``. Its first three floorplans did not finish detailed routing. At 40% utilization (27,803 cells at ``919a65c``) its router was stopped in the first pass with 5,029 violations. At 25% (14,900 µm² core) it went from 10,945 to 1,709 and 1,278 violations in three passes and peaked at 12.8 GB before it was stopped. At 35% with every cell padded by two sites in global placement and one in detailed placement it was stopped 30% into the first pass with 2,243 violations. The fourth floorplan, which spreads the cells over the 35% core (placement density 0.05 above the lower bound) instead of padding them, was taken to global routing at ``919a65c`` with no overflow and -3.6 ps of setup slack at WC on ``rb_fill_i[21]`` to ``ct_walk_o[14]``.

That path runs from a fill owner through the lookup of the filled tag and the lowest-channel pick to the walk of the cut-through piece. ``rb_fill_i`` does not come from a register. It is the return buffer's fill owner, selected between the PHY interface's read fill and the write data path's forward fill, and the read fill passes the decode stage's bypass when ECC is off. ``ct_walk_o`` goes only to the R sequencer's ``walk_q`` register, through its load selection. Mapped alone at ``d76ce43`` (``make synth-port_rseq``), the tightest of those paths at setup is four cells and 104.3 ps, with 34.1 ps of setup. ``syn/constraints.sdc`` therefore gives ``ct_walk_o`` an output budget of 15% of the period (312.5 ps) for the tag table alone. The R sequencer's own layout still times ``ct_walk_i`` with the generic 20% input budget, so the two budgets of this path overlap as the generic ones do, and the whole path is timed only in the assembled synthesis.

Both runs below used the fourth floorplan unchanged, with the tag table at 26,563 cells and a 10,377.7 µm² core. In the first, at ``c3aecf1``, global routing had no overflow (M2 and M3 44.9% and 41.8% used), and timing repair left +5.0 ps after it, because the repair stops at zero slack. Detailed routing took 14 ps of that, and the unit failed only on setup at WC, by 9.1 ps on ``rb_fill_i[7]`` to ``ct_walk_o[25]`` (1,363.0 ps between the budgets). After the second pass 72% of its 1,494 violations were on M2, mostly end-of-line rules, spread over the core with 37 within 3 µm of an edge. The count kept falling, so the floorplan was kept. From ``209cfdf`` the tag table's timing repair aims 50 ps above zero slack (``SETUP_SLACK_MARGIN``), which left +52.8 ps after clock tree synthesis and +32.8 ps after global routing, and the routed unit has +26.7 ps.

.. list-table::
   :header-rows: 1

   * - Run
     - Violations after each pass of detailed routing
     - Detailed routing
     - Router peak
     - Hold buffers at clock tree synthesis
     - Setup slack WC / BC
     - Hold slack WC / BC
   * - Tag table, ``c3aecf1``
     - 9,439, 1,494, 1,039, 4, 0
     - 49 min
     - 11.0 GB
     - 49
     - -9.1 / +709.1 ps
     - +63.7 / +36.6 ps
   * - Tag table, ``209cfdf``
     - 9,230, 1,400, 903, 11, 0
     - 34 min
     - 11.0 GB
     - 49
     - +26.7 / +703.8 ps
     - +60.7 / +36.5 ps

Inline ECC changed the RTL of the reduced queues and scheduler, the read return path, the write data path, the PHY interface, the port arbiter, the R sequencer, the address map and the registers, and the hold of precharges through initialization changed the scheduler, the sequencer and the timing engine. These units were laid out again with their floorplans unchanged, up to three at once, with ``NUM_CORES`` 4 for the larger units and 2 for the smaller ones. Each was laid out at the revision given in the README, whose RTL of the unit is that of the current revision. The R sequencer's router was stopped by signal for about 20 minutes of its run while memory was short, and then went on. The passing runs went as below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Violations after each pass of detailed routing
     - Detailed routing
     - Router peak
     - Hold buffers at clock tree synthesis
   * - Read return path, ``f1bcf95``
     - 1,844, 356, 231, 4, 0
     - 24 min
     - 5.7 GB
     - 1
   * - Registers, ``f1bcf95``
     - 9,347, 1,354, 847, 32, 1, 0
     - 59 min
     - 11.4 GB
     - 377
   * - Queues at reduced depths, ``c3cb168``
     - 7,821, 973, 581, 2, 1, 1, 0
     - 39 min
     - 10.6 GB
     - 181
   * - R sequencer, ``f1bcf95``
     - 5,246, 1,095, 1,061, 54, 1, 1, 0
     - 41 min
     - 4.1 GB
     - 0
   * - Port arbiter, ``f1bcf95``
     - 2,850, 505, 337, 2, 0
     - 17 min
     - 2.8 GB
     - 0
   * - Address map, ``f1bcf95``
     - 611, 71, 43, 7, 4, 0
     - 2 min
     - 1.2 GB
     - 0
   * - Scheduler at reduced depths, ``8658f0d``
     - 10,594, 2,723, 2,133, 99, 6, 5, 5, 0
     - 47 min
     - 8.1 GB
     - 48
   * - Sequencer, ``8658f0d``
     - 1,535, 180, 64, 2, 2, 0
     - 10 min
     - 4.7 GB
     - 0
   * - Timing engine, ``8658f0d``
     - 3,771, 280, 159, 4, 0
     - 22 min
     - 5.6 GB
     - 0
   * - Refresh engine, ``d683075``
     - 1,861, 157, 86, 0
     - 10 min
     - 4.3 GB
     - 0
   * - Timing engine, ``d683075``
     - 4,120, 337, 164, 0
     - 22 min
     - 5.6 GB
     - 0
   * - Scheduler at reduced depths, ``d683075``
     - 11,911, 2,986, 2,745, 77, 4, 2, 2, 0
     - 59 min
     - 8.2 GB
     - 72
   * - Operating-point coordinator, ``d683075``
     - 16, 0
     - 0.3 min
     - 0.9 GB
     - 0
   * - Queues at reduced depths, ``d683075``
     - 8,308, 1,015, 706, 13, 1, 1, 0
     - 37 min
     - 10.6 GB
     - 182
   * - PHY interface, ``d683075``
     - 13,290, 1,351, 651, 5, 0
     - 89 min
     - 17.7 GB
     - 4,386
   * - PHY interface, ``1f5fc9b``
     - 13,101, 1,410, 652, 13, 8, 8, 0
     - 69 min
     - 18.8 GB
     - 4,352
   * - Refresh engine, ``1f5fc9b``
     - 1,961, 189, 52, 4, 4, 0
     - 37 min
     - 4.2 GB
     - 0
   * - Sequencer, ``1f5fc9b``
     - 1,537, 178, 87, 0
     - 31 min
     - 4.6 GB
     - 0
   * - Sequencer, ``5c45420``
     - 1,466, 94, 36, 2, 1, 1, 0
     - 11 min
     - 4.5 GB
     - 0

The PHY interface now holds the ECC fields of its in-order FIFO and the check WR payload, and has 57,272 cells after synthesis where it had 9,367. At its unchanged floorplan (40%, 19,192.5 µm² core, pins on every track of four layers) clock tree synthesis added 3,629 hold buffers. Its router was killed by the kernel for lack of memory in its first two runs, while other routers and the assembled synthesis ran beside it: 20% into its first pass with no violation counted yet at 12.6 GB, and 70% into its first pass with 4,224 violations at 14.2 GB. The third run took the same global route (``f1bcf95``) through detailed routing with no other large job on the machine and passed every check, with 11,291, 837, 307, 4 and 0 violations after its five passes, 21 minutes of detailed routing and a router peak of 20.1 GB. Setup slack is +101.6 ps at WC and +736.6 ps at BC, and hold slack +80.0 ps and +31.0 ps. ``ydm_phy_if.sv`` has not changed since ``f1bcf95``. The package functions that it uses were rewritten since for Icarus, field by field, to give the same group, which was read and not checked by an equivalence run.

The write data path has 27,094 cells with ECC, where it had 23,230. With its floorplan unchanged (40%, 4 x 2 µm macro halos, pins on every second track) global routing stopped with congestion after 30 extra iterations, with 3,821 overflows, 1,911 of them on M6, 651 on M4 and 445 on M5. The overflows lay along the right edge and in the bottom middle, where the macro placer had set a column and a row of register files against the core edge. Their M1 to M4 blockage lay across the escape routes of about 2,300 pins on the right edge, and an RTLMP fence kept them from the edges in x but not in y. In the second attempt the register files are placed by hand in columns in the middle (``syn/wrdata_macros.tcl``), each with a channel on its left for its pin column. At 30% utilization (a 158 µm die) clock tree synthesis found 2,213 hold violations, the worst -203 ps, and hold repair stopped at its buffer limit after 8,201 buffers with -89.3 ps left. At 40% it found 2,017, the worst -178 ps, and stopped at that limit after 8,099 buffers with -2.5 ps and -45.3 ps of total hold slack left, so neither run reached global routing (K4). The flow sets the limit as a share of the instances, and no setting was changed to raise it.

The second attempt's placement at 40% was timed again after clock tree synthesis and before hold repair. Every hold violation started at an input port, whose minimum delay is 208 ps, and none started at a flop or a register file. The clock reached the flops late because the pin placer had set ``clk_i`` in the top right corner of the 138 µm die, about 130 µm of wire from the root of the tree. At WC the clock needed 137 ps to leave the tree's first buffer, and its five levels below took about 270 ps more. The register files are on a tree of their own, which clock tree synthesis balanced against the flops' tree with two delay buffers. They get the clock about 35 ps before the flops, so no path from a flop into a register file failed hold. Each violation needed delay only on its own input path, and repair spent its 8,099 buffers on about 2,000 of them.

.. list-table::
   :header-rows: 1

   * - Before hold repair, second attempt at 40%
     - WC
     - BC
   * - Clock latency at the flops
     - 375 to 407 ps
     - 238 to 266 ps
   * - Clock latency at the register files
     - 333 to 388 ps
     - 213 to 260 ps
   * - Input ports to flops, data and reset removal
     - 1,402 endpoints, worst -178.2 ps, median -102.0 ps
     - 1,004 endpoints, worst -62.9 ps
   * - Input ports to register file inputs
     - 609 endpoints, worst -120.6 ps
     - 577 endpoints, worst -48.4 ps

In the third attempt the clock pin is kept to the middle of the top edge (x from 62 to 76 µm, ``syn/wrdata_pins.tcl``). Moved there on the second attempt's placement, it gave the flops their clock about 70 ps earlier. That left 1,424 violations at WC, the worst -110.7 ps and the median at the flops -44.8 ps, and 4 at BC, and hold repair cleared them with 2,277 buffers. That repair left many input paths at zero slack before routing, so it now aims 10 ps above zero (``HOLD_SLACK_MARGIN``), which took 2,922 buffers on the same placement. The buffer limit, the SDC and the macro placement are unchanged.

The third attempt ran at ``acde919`` with ``NUM_CORES=4``, beside test builds and another unit's synthesis. The core is 16,894.3 µm² at 40%. After clock tree synthesis the clock reached the flops 308 to 371 ps after the edge at WC (188 to 239 ps at BC) and the register files 265 to 330 ps after it. Hold repair found 1,626 endpoints below its 10 ps target, the worst at -96.6 ps, and added 3,542 buffers, which left +10.0 ps. Global routing had no overflow after 6 extra iterations, with M2, M3 and M6 38.8%, 38.2% and 43.5% used, and its repair added 75 hold buffers. The first detailed routing was killed by the kernel for lack of memory 50% into its first pass at 10.5 GB, while the other unit's timing run held 12.9 GB, and the route was started again from the same global route. Every net was routed with no violation left, and the unit failed only on hold at BC, by 1.8 ps. The four failing endpoints are data inputs of one in-flight register file (column 9), fed from the check WR line (``check_line_q``). The leaf buffer that drives that register file's clock pin reaches it through 58.5 ps of routed wire at BC, so the clock arrives about 48 ps after the launching flop's.

.. list-table::
   :header-rows: 1

   * - Run
     - Violations after each pass of detailed routing
     - Detailed routing
     - Router peak
     - Hold buffers at clock tree synthesis
     - Setup slack WC / BC
     - Hold slack WC / BC
   * - Write data path, ``acde919``
     - 9,946, 1,232, 685, 11, 0
     - 74 min
     - 13.3 GB
     - 3,542
     - +415.1 / +819.0 ps
     - +20.1 / -1.8 ps
   * - Write data path, ``46496ff``
     - 10,044, 1,297, 768, 26, 2, 2, 1, 1, 0
     - 44 min
     - 12.7 GB
     - 4,444
     - +399.7 / +824.6 ps
     - +42.7 / +15.8 ps

A floorplan setting in ``syn/config.mk`` is not a make dependency, so a unit's layout steps must be cleaned before a changed setting takes effect. The SDC is a dependency of synthesis, so a change to it starts every unit's layout again from synthesis. The detailed router took 6.1 GB for the timing engine (14,062 cells), 11.0 GB for the tag table and 16.6 GB for the ECC cache, so two routers of the larger units do not fit in 24 GB beside other work. The router memory given is the router's own peak figure.

Gate-level check
----------------

``make gls`` runs ``syn/gls/run.py`` on the netlist of the small build in Icarus Verilog 13. The cell models are the ASAP7 RVT models of the flow (``asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v``, ``asap7sc7p5t_SEQ_RVT_TT_220101.v`` and ``empty.v``), and the register-file macros use the project's models in ``rtl/prim/asap7``. Every flop starts at X.

``syn/gls/run.py`` runs the start from X and then two top-level tests on one compiled image, and it fails if either test fails or does not run. ``NetlistInitTraffic`` (``syn/gls/gls_tests.py``) reuses ``InitTraffic``. ``NetlistEccTraffic`` reuses ``EccGroupTraffic`` with inline ECC on. ``ECC_EN`` is a register setting, so the small build's netlist already contains the ECC logic. The zero fill of one row of every bank (896 data WRs and their check WRs) takes most of the test's cycles, and its traffic is cut to 16 random bursts per port, which must write words both whole and in part. Every read is checked against the reference model, the reads at the end cover every piece of the three groups, and the inline ECC command check watches the PHY commands. Neither test runs the queue consistency check, which reads RTL registers by name that the netlist does not keep. Instead, ``NetlistEccTraffic`` waits until ``CHAN_STATUS`` reads the write queue empty, then compares the device model's memory with the reference model and every written word with its check byte. The start from X (``syn/gls/ydm_gls_x.sv``) checks that every control output is known in each of 400 cycles after reset is released, across one APB read. The outputs checked are AXI valid and ready, PHY command slot valid, write data valid, the frequency, update and retraining handshakes, PHY init start, APB ready and the interrupt.

Icarus does not pass a netlist port's value to an array of packed structs, so both checks use harnesses of plain vectors. The test's harness (``syn/gls/ydm_gls_tb.sv``) keeps the signal names of ``dv/tb/ydm_tb.sv`` for the small build. The port monitors read the payloads of all ports of an AXI channel as one vector. On Icarus the response flops of a port stay at X until the port first answers, and the AXI masters drive their request payloads X until their first transfer. The harness therefore shows the monitors each port's payload only while its valid is asserted, and the netlist receives the request payloads as driven. Write data bytes that the mask disables can also be X, for example bytes of a write data buffer entry that no strobe has written, and the harness gives them to the PHY model as zero. A payload whose valid is asserted, an unmasked data byte and the mask reach the testbench unchanged, so an unknown bit in any of them still fails the test. Icarus also neither parses an assignment pattern with member names nor elaborates a part-select of a struct member, so the package avoids both.

At ``b8aa2a0`` the synthesis step of ``make gls`` wrote the netlist, but Icarus could not read the package, so no check ran. ``9381754`` and ``a21b446`` rewrite two functions of the package, with the same results, so that Icarus reads them, and ``7ad7bfe`` and ``2eef074`` change only the harness. Two runs of ``make gls`` at ``9381754`` and a synthesis at ``a21b446`` were killed when the machine ran out of memory beside layout runs, and ``syn/gls/run.py`` then passed at ``2eef074`` on the netlist of ``b8aa2a0`` in 20 minutes. The whole ``make gls`` run at ``3cac7a6`` took about 35 minutes with ``NUM_CORES=2`` beside layout runs, and gave a netlist of 456,191 cells (63,938.6 µm²) and the same cycle counts as the run at ``2eef074``, 726 for ``NetlistInitTraffic`` and 3,190 for ``NetlistEccTraffic``. The run at ``d683075``, the RTL after the mends of the load step, the PHY read delay, the refresh round, the derating fall, the kept row and the insertion block, gave 460,909 cells (64,699.2 µm²) and the cycle counts of the table, in 36 minutes beside four layout runs. The table gives the run at ``1f5fc9b``, after the mends of the urgent refresh pick and of PHY requests in power-down. It took 45 minutes beside two layout runs and test runs: 18 minutes of synthesis, 3.1 minutes for the start from X, 4.4 minutes for ``NetlistInitTraffic`` and 18.3 minutes for ``NetlistEccTraffic``. The sequencer's idle count during a PHY hold (``5c45420``) changed later and has not been through ``make gls``. A cycle count is the simulated time at 2,000 ps per cycle. The start from X and ``NetlistInitTraffic`` also passed on that netlist at ``a21b446`` and ``7ad7bfe``. ``NetlistEccTraffic`` failed there 3 cycles into its traffic at ``a21b446``, because a port monitor read a request payload that an AXI master still drove X, and in cycle 2,813 at ``7ad7bfe``, because the PHY model read write data with an unknown bit. The test passes at ``2eef074``, so the unknown bits lay only in masked bytes. On Verilator the same test passes on the RTL of ``a21b446`` in the same 3,190 cycles, with the same command counts.

Earlier runs of ``make gls`` passed at ``10cf268``, ``9070052``, ``6c1ca13`` and ``919a65c`` with ``NetlistInitTraffic`` alone, in 726 cycles each. At ``919a65c``, the RTL of release 1.0, the netlist had 292,054 cells (34 register-file macros, 42,277.1 µm²), and the run took 25 minutes with ``NUM_CORES=2`` beside two layout runs: 17 minutes of synthesis at 1.6 GB peak, 3 minutes for the start from X and 5 minutes for the test. The Verilator row is an earlier run of ``NetlistInitTraffic``, in which Verilator ran out of memory. It was not tried again with other options, because the tests complete on Icarus in minutes.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Time
   * - Synthesis of the small build at ``1f5fc9b``
     - Netlist written, 461,069 cells (34 register-file macros), 64,714.6 µm²
     - 18 min on one core, beside other runs
   * - Start from X on Icarus
     - Passed, 400 cycles
     - 3.1 min for compile and simulation
   * - ``NetlistInitTraffic`` on Icarus
     - Passed in 729 cycles, every one of the 24 reads matching the reference model
     - 4.4 min for compile and simulation
   * - ``NetlistEccTraffic`` on Icarus
     - Passed in 3,159 cycles, 2,657 of them before the traffic. The traffic wrote 20 words whole and 16 in part, and all 43 read pieces matched the reference model. The 896 data pieces held by the device model matched the reference model, every written word matched its check byte, and the command check saw 913 data WRs, 120 check WRs, 57 data RDs and 4 check RDs with no rule broken
     - 18.3 min simulation
   * - ``NetlistInitTraffic`` on Verilator 5.052
     - Not completed, because Verilator was killed when the machine ran out of memory, 50 min into its front end with 7.1 GB resident and before any C++ was written
     - 50 min

What is not run
---------------

CI runs ``make lint elab test coverage formal mutants``. The Murphi models (``make model``), the repeats of ``make sweep`` (CI runs), synthesis (``make synth``), layout (``make pnr``) and the gate-level check (``make gls``) are run outside CI.
