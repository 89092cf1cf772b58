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
   * - ``test_review_*``
     - The cases R1 to R6 of the second review
   * - ``test_target_*``
     - The performance targets, measured on the large build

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
     - 828 cycles, fails (K35)
   * - ``test_qos_aging``
     - large
     - Longest time a write spends in the queue (B to WR), over 1,339 writes
     - 1,024 cycles (twice AGE_CAP)
     - 1,167 cycles, fails (K35)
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

The tests must reach each of these. The queue unit test asserts that it hit every insertion-table row and every DR1 timing case.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reached by
   * - Every row of the insertion table
     - queue unit test, ``test_same_address``
   * - A read hitting a partially masked queued write
     - ``test_partial_masked_read``, ``test_same_address``
   * - A write picked in the same and in the previous cycle as insertion stage 2
     - queue unit test, ``test_dr1_window``
   * - A chained write behind a held read (R1)
     - queue unit test, ``test_review_chained_write``
   * - Write mode ended by an older urgent read, and kept for an urgent write
     - scheduler unit test, ``test_review_urgent_mode``
   * - An operating-point switch requested with full write queues and refresh debt at its limit
     - ``test_switch_full_queues``
   * - A row-hit stream that meets a refresh that can no longer be postponed
     - scheduler unit test, ``test_dr5_refresh_meets_hits``, ``test_refresh_meets_row_hits``
   * - A PHY update request arriving in each step of a switch
     - ``test_update_mid_switch``
   * - Reset asserted with bursts half accepted
     - ``test_reset_half_accepted``, ``test_reset_mid_traffic``
   * - Every burst type and size, and WRAP lengths 2, 4, 8 and 16
     - port unit test, ``test_bursts``
   * - Ratios 16, 8 and 4
     - data path unit test, ``test_switch_full_queues``
   * - Power-down and self-refresh entry and exit
     - sequencer unit test, ``test_power_wake``
   * - Refresh at the postpone limit, pull-in, all-bank fallback
     - refresh unit test

Mutants
-------

``dv/mutants/table.csv`` holds 30 one-line faults drawn once across the units, half in control logic. These are deliberate test bugs, applied only to a copy of the RTL. ``python3 dv/mutants/run.py`` applies each to a copy and runs the unit test named in its row. A mutant is killed when that test fails. A copy that does not build, or whose line is gone, does not count as a kill.

What is not run
---------------

The coverage, formal and mutant targets are not yet part of ``make`` and CI. ``doc/known_issues.rst`` lists them.
