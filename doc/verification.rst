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
   * - ``test_update_at_refresh_limit``
     - PHY update request with refresh debt at the postpone limit, and an update request in the middle of a switch
   * - ``test_power_wake``
     - Reads arriving in power-down, in self-refresh and during an update grant
   * - ``test_review_*``
     - The cases R1 to R6 of the second review
   * - ``test_target_*``
     - The performance targets, measured on the large build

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
     - ``test_same_address``
   * - A write picked in the same and in the previous cycle as insertion stage 2
     - queue unit test, ``test_dr1_window``
   * - A chained write behind a held read (R1)
     - queue unit test, ``test_review_chained_write``
   * - Write mode ended by an older urgent read, and kept for an urgent write
     - scheduler unit test, ``test_review_urgent_mode``
   * - An urgent miss and a non-urgent miss of the other queue in one bank, with the mode held by an urgent entry that cannot issue, in both mode orders
     - scheduler unit test, ``urgent_miss_beside_other_queue``
   * - Share of ACT opportunities used under uniform random misses on the top point's set
     - scheduler unit test, ``random_traffic_activate_share``
   * - An operating-point switch requested with full write queues and refresh debt at its limit
     - ``test_switch_full_queues``
   * - A row-hit stream that meets a refresh that can no longer be postponed
     - scheduler unit test, ``test_dr5_refresh_meets_hits``
   * - A PHY update request arriving mid-switch
     - ``test_update_at_refresh_limit``
   * - Reset asserted with bursts half accepted
     - ``test_reset_mid_traffic``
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
