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
     - Sequential byte memory with the AXI ordering rules. For a read and a write in flight at once it accepts exactly the outcomes of "Outcomes on one address".
   * - Device model
     - ``dv/model/device.py``
     - One per channel. Sparse data, every command checked against the active timing set, bank state and power state, refresh deadline and refresh count of every bank, set point
   * - PHY model
     - ``dv/model/phy.py``
     - Read data at RL, write data capture at WL, frequency, initialization, update and retraining handshakes
   * - Consistency check
     - ``dv/model/consistency.py``
     - Applies every queued write in arrival order to a copy of the device memory and compares the result with the reference model

The consistency check follows the flushing method of *Formal Verification of Pipelined Processors: Term-Level Flushing* and the completion functions of *Systematic Verification of Pipelined Microprocessors: Completion Functions*. The queued writes are the partially completed instructions. Completing them in arrival order must give the state of the sequential specification machine, which is the reference model. It reads only the names listed in ``doc/architecture.rst`` under "Verification access".

Every test has a fixed seed and a cycle watchdog. The device model fails a test on the first forbidden command, and the reference model fails it on the first wrong byte, response or order. At the end of every test each accepted burst must have been answered exactly once.

Test timing sets
----------------

Every top-level test programs the four timing sets of ``dv/tests/cases/timing_sets.json``, which also holds the values not listed here. They are the project's own, in controller cycles at 480 MHz, and match no particular device. Core timings are rounded up from nanoseconds and never shortened to meet a target, and the top point's set is checked against the project limits in ``dv/model/timing.py`` (tRCD and tRP of at least 9, tRRD of at least 2, tFAW of at least 10, tCCD_L of 4, tRFCpb of at least 65, tREFI of at most 1,900). Every target is measured at point 0.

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
     - 2 / 10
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

Uniform random traffic needs one ACT for every piece, so at point 0 the data bus can be busy for at most 2 / tRRD and 8 / tFAW of its cycles, which is 80%. The random-traffic target of 65% therefore needs about 81% of the ACT opportunities, refresh and turnarounds included. Note that the register reset values of the timing sets are not the test set (their tRRD is 3).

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
     - Independent splitter and address map, a fake channel with random grant and fill latency
   * - Queues and hazard tracker
     - ``dv/unit/txq``
     - Insertion-table model, in-order specification memory and device memory, consistency check every 7 cycles
   * - Scheduler and timing engine
     - ``dv/unit/sched``
     - Queue stand-in and an independent device timing checker
   * - Channel data path
     - ``dv/unit/datapath``
     - Cycle model of the PHY interface, write data path and return buffer, and of the arbiter
   * - Refresh engine
     - ``dv/unit/refresh``
     - Debt, rounds and per-bank refresh age
   * - Sequencer and coordinator
     - ``dv/unit/seq``
     - Microcode walker with a PHY handshake model
   * - Registers and counters
     - ``dv/unit/regs``
     - Register file model built from the register map
   * - Primitives
     - ``dv/unit/prim``
     - One model per primitive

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
   * - ``test_same_address``
     - Forward, hold, merge, WAR and WAW across ports, including a read that hits a partially masked queued write
   * - ``test_dr1_window`` to ``test_dr6_first_cycle``
     - The design review cases DR1 to DR6 (``doc/design_review.rst``)
   * - ``test_static_registers``
     - Static settings written in and out of the configuration state
   * - ``test_errors``
     - DECERR, SLVERR and exclusive accesses
   * - ``test_reset_mid_traffic``
     - Reset asserted in mid-traffic and with bursts half accepted, and an access in the first cycle after reset
   * - ``test_switch_full_queues``
     - Operating-point switch with full write queues and refresh debt at its limit
   * - ``test_partial_masked_read``
     - Reads that arrive while a write with a partial byte mask is queued, inside, across and outside its written bytes and over the whole piece, from both ports, with a second partial write chained behind the first
   * - ``test_refresh_meets_row_hits``
     - A row-hit stream to one bank whose refresh is postponed to the limit. The forced refresh must cut into the stream with the debt from the command log at the limit.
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
   * - ``test_qos_aging``
     - Five ports at QoS 15 keep both queues of channel 0 full while a port at QoS 0 keeps one read and one write in flight. The QoS 0 write must pass the arbiter (AW to B) within AGE_LIMIT + AGE_CAP, every write must issue within twice AGE_CAP of its B and every read within the sum of the two of its AR. The specification gives no bound for either wait, so these are the test's own until it does.
   * - ``test_return_path_stall``
     - Port 0 holds RREADY low for about 3,900 cycles with reads up to its return-buffer quota (16 lines) in every channel, while ports 1 to 5 stream reads through the same channels. Their R beats per cycle must reach at least 90% of what they reach with port 0 idle, and port 0's data is checked once RREADY rises.
   * - ``test_power_idle_refresh``
     - Power-down on its idle timer with refresh running and refreshes issued from power-down, then an AR and an AW each presented in the first cycle after a PDE and after an SRE
   * - ``test_switch_in_self_refresh``
     - An operating-point switch requested while channel 0 is in self-refresh and the other channels carry traffic (large build)
   * - ``test_refresh_before_init``
     - ``REF_CTRL.ENABLE`` written long before ``CTRL.INIT``. The refresh debt and its peak are at most two credits after initialization, and no channel runs ahead of its credits by more than the pull-in limit
   * - ``test_temp_derating``
     - The device model answers the periodic temperature MRR with values that change over time, and checks every bank's refresh against the derated window and count from the MRR that returns a new value. The test also checks that the temperature reads are ``TEMP_INTERVAL`` apart within 200 cycles and that each derated phase issues at least three quarters of its REFPB credits
   * - ``test_periodic_calibration``
     - Periodic calibration under random traffic. The MPC opcode comes from the sequence table, and consecutive calibrations are ``CAL_INTERVAL`` apart within 200 cycles
   * - ``test_points_traffic``
     - Random mixed traffic with backpressure at each operating point in turn (ratios 16, 8, 8 and 4), over blocks shared by every point
   * - ``test_switch_storm``
     - 24 operating-point switches in a row, requested at random times and cycling through all four points, under random traffic on every port of the large build
   * - ``test_review_*``
     - The cases R1 to R6 of the second review
   * - ``test_target_*``
     - The performance targets, measured on the large build. ``test_target_random`` also reports the share of ACT opportunities used and checks that every master offers an AR or an AW in at least 95% of the window cycles, so that the stimulus does not hold the rate down. ``test_target_idle_latency`` holds every sample to RL + 14 cycles and reports separately the samples that meet a refresh at its postpone limit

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
     - Longest wait of the QoS 0 port's writes at the arbiter (AW to B), over 92 writes. Five writes of other ports entered the channel while the worst one had aged.
     - 576 cycles (AGE_LIMIT 64 + AGE_CAP 512)
     - 828 cycles, fails (K42)
   * - ``test_qos_aging``
     - large
     - Longest time a write spends in the queue (B to WR), over 1,339 writes
     - 1,024 cycles (twice AGE_CAP)
     - 1,167 cycles, fails (K42)
   * - ``test_qos_aging``
     - large
     - Longest AR to RD, over 1,349 reads (QoS 0 port alone 1,046)
     - 1,600 cycles
     - 1,267 cycles
   * - ``test_return_path_stall``
     - large
     - R beats per cycle of ports 1 to 5, port 0 idle and port 0 stalled with 64 reads held
     - at least 90% of the first
     - 4.0 and 4.0 (every channel's data bus full)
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

Cover points
------------

The tests must reach each of these. The queue unit test also asserts that it hit every insertion-table row and every DR1 timing case. Each point is a set of ``cover property`` statements in ``dv/cover``, bound into the module that holds the event, and ``make coverage`` reports it hit only when every one of its properties was hit in some test (``dv/cover/points.csv``).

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
     - scheduler unit test, ``test_review_urgent_mode``
   * - CP6
     - An operating-point switch requested with full write queues and refresh debt at its limit
     - ``test_switch_full_queues``
   * - CP7
     - A row-hit stream that meets a refresh that can no longer be postponed
     - scheduler unit test, ``test_dr5_refresh_meets_hits``, ``test_refresh_meets_row_hits``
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
     - Refresh at the postpone limit, pull-in, all-bank fallback
     - refresh unit test
   * - CP14
     - A refresh issued from power-down
     - ``test_power_idle_refresh``
   * - CP15
     - An AR or AW in the first cycle after power-down or self-refresh entry
     - ``test_power_idle_refresh``
   * - CP16
     - A switch requested while a channel is in self-refresh
     - ``test_switch_in_self_refresh``
   * - CP17
     - A change of the derating shift, up and down
     - ``test_temp_derating``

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

Mutants
-------

``dv/mutants/table.csv`` holds 30 one-line faults drawn once across the units, half in control logic. These are deliberate test bugs, applied only to a copy of the RTL. ``python3 dv/mutants/run.py`` applies each to a copy and runs the unit test named in its row. A mutant is killed when that test fails. A copy that does not build, or whose line is gone, does not count as a kill.

What is not run
---------------

The coverage, formal and mutant targets are not yet part of ``make`` and CI. ``doc/known_issues.rst`` lists them.
