Release notes
=============

Yarker-DMC 1.0 is the first release of the four-channel LPDDR5X-class memory controller for x16 devices, at revision ``42d2d5a``, whose RTL is that of ``919a65c``. It is written in SystemVerilog for ASAP7 with one 480 MHz clock and takes six 256-bit AXI4 ports down to a command-level PHY interface of the project's own design. The ports, registers and protocol are given in the Interface specification, which is the reference for verification.

Contents
--------

Both builds are tops of the same RTL with their own parameters and file lists.

.. list-table::
   :header-rows: 1

   * - Build
     - Channels
     - Ports
     - Read / write queue per channel
     - File list
   * - large
     - 4
     - 6
     - 64 / 48
     - ``rtl/ydm_large.f``
   * - small
     - 1
     - 2
     - 32 / 24
     - ``rtl/ydm_small.f``

Every unit of the requirements is in the RTL and runs in the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Unit
     - Contains
   * - Port front end
     - AXI4 slave with 8-bit IDs, splitting INCR, WRAP and FIXED bursts of every size, narrow and unaligned ones included, into 64-byte pieces. Write-data credits, per-ID response tags and per-ID read order across channels
   * - Address map and port arbiter
     - Programmable channel, bank-group, bank, row and column fields with XOR bank hashing. AxQOS arbitration with aging and return-buffer quotas
   * - Queues and hazard tracker
     - Read and write CAMs with arrival sequence numbers, forwarding from the latest matching write, holds for partially covered reads and full-overwrite merging
   * - Bank and timing engine
     - Open rows and counters of 16 banks, bank-group spacing, the four-activate window and four timing sets
   * - Command scheduler
     - First-ready, first-come picks with bank-group interleaving, read and write modes with watermarks and a minimum batch, an adaptive page policy, two commands per cycle and a stated forward-progress bound
   * - Refresh and maintenance engine
     - Per-bank refresh with postpone and pull-in, all-bank fallback, temperature derating and periodic calibration
   * - Operating-point and power sequencer
     - Microcoded initialization, operating-point switch, power-down and self-refresh on idle timers
   * - PHY interface and update arbiter
     - Two decoded command slots per cycle, programmable RL and WL at 16, 8 or 4 beats per cycle, update and retraining grants within a programmed window
   * - Read return path
     - 64-line return buffer per channel
   * - Write data path
     - Write data buffer, with byte strobes turned into data masks
   * - Registers and counters
     - APB4 registers with shadowed timing sets, and counters of utilization, row hits, turnarounds, refresh debt and queue occupancy with a snapshot

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Folder or file
     - Contains
   * - ``rtl/``
     - RTL of both builds and their file lists
   * - ``dv/``
     - Testbench on cocotb 2.1 and pyuvm, the reference and device models, unit testbenches, cover points, the mutant table, and the project's test inputs in ``dv/tests/cases``
   * - ``formal/``
     - SymbiYosys proof of the queues and hazard tracker
   * - ``model/``
     - Murphi models of the queue ordering rules and the scheduler pipeline
   * - ``syn/``
     - Flow configuration, SDC, layout check and gate-level check for the OpenROAD flow scripts on ASAP7
   * - ``sw/include/ydm_regs.h``
     - Register header for software
   * - ``doc/``
     - Interface specification, microarchitecture, verification plan, design review, protocol models, known issues and these notes
   * - ``Makefile``, ``.ci/run``
     - Make targets and the CI script

Measured results
----------------

The targets were measured on the large build at operating point 0 of the project's own test timing sets (Verification plan, "Test timing sets"), which match no particular device.

.. list-table::
   :header-rows: 1
   :widths: 24 14 28 12 22

   * - Target
     - Requirement
     - Measured
     - Make target
     - Test
   * - Sequential 64-byte reads, one port, one channel, refresh running, 20,000 cycles
     - at least 90% data-bus utilization
     - 100%
     - ``make test``
     - ``test_target_sequential``
   * - Six ports, uniform random 64-byte accesses, two reads per write
     - at least 65% per channel
     - 67.3% to 67.8%, with 84.1% to 84.7% of the ACT opportunities used, at the scheduler settings recommended for bandwidth
     - ``make test``
     - ``test_target_random``
   * - Operating-point switch with full queues, beyond drain and PHY lock
     - at most 150 cycles
     - 135 cycles, with the debt above the postpone limit at the request
     - ``make test``
     - ``test_switch_full_queues``
   * - The same switch requested while a PHY update holds the command bus
     - at most 150 cycles
     - 135 cycles
     - ``make test``
     - ``test_switch_full_queues_in_hold``
   * - Switch in all-bank refresh with a REFAB running at the join release
     - at most 150 cycles
     - 205 and 223 cycles (missed, K84)
     - ``make test``
     - ``test_dr21_switch_after_self_refresh_release``, ``test_dr21_switch_after_self_refresh_paydown``
   * - Idle read to a closed bank, AR handshake to first R beat
     - at most RL + 14 = 26 cycles
     - 26 cycles in 29 of 30 samples, 29 cycles in one in which a REFPB issues in the cycle of the AR handshake (missed, K32)
     - ``make test``
     - ``test_target_idle_latency``

Synthesis uses the slow-corner (WC) libraries, the 2,083 ps clock and 20% of the period as the budget of every input and output. Timing is taken on the synthesized netlist with ideal clocks and no wire parasitics, and the large build is timed as an assembly of separately synthesized netlists.

.. list-table::
   :header-rows: 1

   * - Design
     - Revision
     - Cells
     - Area (µm²)
     - Worst setup slack (WC)
     - Failing endpoints
     - Make target
   * - Large build, assembled
     - ``919a65c``
     - 1,547,666 (120 macros)
     - 220,859.0
     - +80.2 ps
     - 0
     - ``make synth``
   * - Channel
     - ``919a65c``
     - 292,216 (30 macros)
     - 42,384.6
     - +101.3 ps
     - 0
     - ``make synth-channel``

The gate-level check runs on the netlist of the small build in Icarus Verilog 13, with every flop starting at X.

.. list-table::
   :header-rows: 1

   * - Check
     - Result at ``919a65c``
     - Make target
     - Test
   * - Synthesis of the small build
     - 292,054 cells, 42,277.1 µm², 34 register-file macros
     - ``make gls``
     - synthesis only
   * - Start from X
     - Passed, every control output known in each of 400 cycles after reset is released
     - ``make gls``
     - ``syn/gls/ydm_gls_x.sv``
   * - Initialization, then eight 64-byte writes and twelve 64-byte reads on each of the two ports
     - Passed in 726 cycles, every one of the 24 reads matching the reference model
     - ``make gls``
     - ``NetlistInitTraffic``

The RTL of release 1.0 is that of ``919a65c``.

Continuous integration
----------------------

``.ci/run`` runs ``make lint elab test coverage formal mutants`` as separate steps and fails if any step fails. The run of the release was made on a clean clone at ``f431009``, whose RTL and tests are those of the release, with ``CI=true`` and an empty home directory. Every step passed in 3,489 s on eight cores beside layout and synthesis runs (Verification plan, "CI runs").

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Make target
     - Result
   * - ``make lint``
     - Verilator ``-Wall`` and slang on both builds, passed
   * - ``make elab``
     - Yosys elaboration of both builds, passed with no latch, combinational loop, or undriven or multiply driven net
   * - ``make test``
     - 404 tests passed and 5 expected failures, which are the tests of K32, K77, K84 (two) and K85
   * - ``make coverage``
     - 97.0% of RTL lines and 98.2% of branches against 90%, with all 73 cover properties hit
   * - ``make formal``
     - The queues and hazard tracker at 4 read and 4 write entries, 2 banks and 3 address bits. Five tasks are unbounded proofs, ``wait`` is a bounded check to depth 40, and ``bug`` fails at step 8 on a copy with a deliberate test bug, as it must
   * - ``make mutants``
     - 30 of the 32 one-line faults killed, and the two survivors (M20 and M28) waived because they change logic that reaches no output

Runs outside CI
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Make target
     - State
   * - ``make model``
     - The Murphi models, which need rumur, run in cut-down settings (K20, K21). Their sizes and results are given in Protocol models, "Sizes and results"
   * - ``make synth``, ``make synth-units``
     - At ``919a65c`` the large build, assembled from a channel, a port and the top-level glue, meets 480 MHz at the slow corner after synthesis (table above)
   * - ``make pnr``
     - Not passed on every unit (K4, table below)
   * - ``make gls``
     - Passed at ``919a65c`` (table above)

Layout
------

``make pnr-<unit>`` runs the stock flow to the end on one unit of ``PNR_UNITS`` with the configuration and SDC of synthesis, and ``syn/pnr_check.tcl`` then checks the routed design with wire parasitics and propagated clocks. A unit passes with every net routed, no router DRC violation and no negative setup or hold slack at the slow (WC) and fast (BC) corners. Units are laid out whole at the parameters of the large build, except the scheduler and the queues, which are past 40,000 cells at full depth and are laid out with 16 read and 12 write entries. The assembled large build is not laid out whole. Slacks are given as WC / BC.

.. list-table::
   :header-rows: 1
   :widths: 20 18 10 52

   * - Unit
     - Make target
     - Revision
     - State
   * - Operating-point coordinator
     - ``make pnr-opctl``
     - ``9c405f0``
     - Passed. Setup +1,143.1 / +1,197.4 ps, hold +82.8 / +37.5 ps
   * - Counters
     - ``make pnr-counters``
     - ``9c405f0``
     - Passed. Setup +1,277.1 / +1,503.6 ps, hold +48.8 / +37.0 ps
   * - Refresh engine
     - ``make pnr-refresh``
     - ``a5e38ef``
     - Passed. Setup +292.1 / +1,025.8 ps, hold +78.8 / +36.1 ps
   * - Address map
     - ``make pnr-addr_map``
     - ``9c405f0``
     - Passed. Setup +690.7 / +997.2 ps, hold +277.7 / +241.3 ps
   * - B response FIFO
     - ``make pnr-port_bresp``
     - ``9c405f0``
     - Passed. Setup +1,210.7 / +1,460.4 ps, hold +89.8 / +40.8 ps
   * - Sequencer
     - ``make pnr-seq``
     - ``90a40bd``
     - Passed. Setup +865.1 / +1,075.5 ps, hold +90.9 / +40.9 ps
   * - W staging
     - ``make pnr-port_wstage``
     - ``20c5357``
     - Passed. Setup +531.4 / +1,128.7 ps, hold +50.7 / +38.9 ps
   * - Burst splitter
     - ``make pnr-port_split``
     - ``95ad5f7``
     - Passed. Setup +43.6 / +695.5 ps, hold +82.6 / +37.2 ps
   * - Port arbiter
     - ``make pnr-port_arb``
     - ``30afddc``
     - Passed. Setup +147.2 / +727.1 ps, hold +85.8 / +43.1 ps
   * - Timing engine
     - ``make pnr-timing``
     - ``48bbc81``
     - Passed. Setup +367.7 / +836.8 ps, hold +42.0 / +34.8 ps
   * - PHY interface
     - ``make pnr-phy_if``
     - ``bf51faf``
     - Passed. Setup +540.1 / +944.3 ps, hold +55.9 / +31.5 ps
   * - Read return path
     - ``make pnr-rdret``
     - ``e7a4d9f``
     - Passed. Setup +550.3 / +909.6 ps, hold +62.1 / +43.9 ps
   * - R sequencer
     - ``make pnr-port_rseq``
     - ``88f1295``
     - Passed. Setup +552.9 / +1,071.2 ps, hold +49.0 / +37.7 ps
   * - Tag table
     - ``make pnr-port_tags``
     - not recorded
     - Not passed. Detailed routing has not finished in three floorplans, at best with 1,278 violations after the third pass at 25% utilization
   * - Queues at reduced depths
     - ``make pnr-txq_reduced``
     - ``919a65c``
     - Passed. Setup +531.5 / +1,080.0 ps, hold +62.2 / +36.8 ps
   * - Scheduler at reduced depths
     - ``make pnr-sched_reduced``
     - ``919a65c``
     - Passed. Setup +108.8 / +721.5 ps, hold +35.0 / +34.8 ps
   * - Registers
     - ``make pnr-regs``
     - ``919a65c``
     - Passed. Setup +666.7 / +1,138.6 ps, hold +50.8 / +37.7 ps
   * - Write data path
     - ``make pnr-wrdata``
     - ``32c2669``, whose write data path is that of ``919a65c``
     - Passed. Setup +399.1 / +845.3 ps, hold +60.0 / +8.7 ps

A revision is the one laid out, or for runs made before revisions were noted, the commit that recorded the run. The refresh engine's RTL changed after ``a5e38ef`` only in the reset value of one status flop.

Known issues
------------

Each line is given with its reason in Known issues. The expected failures of ``make test`` are those of K32, K77, K84 and K85.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Id
     - Class
     - Summary
   * - K4
     - layout miss
     - ``make pnr`` has not passed on the tag table
   * - K32
     - target miss
     - An idle read misses its latency target when a REFPB of another bank issues in the cycle of its AR handshake
   * - K84
     - target miss
     - A switch in all-bank refresh misses its target when a REFAB runs at the join release, falls due in the frequency step or ends the drain
   * - K77
     - expected failure
     - The scheduler unit case of random traffic at the reset age cap uses fewer ACT opportunities than the case requires, which is a weakness of bandwidth away from the recommended settings
   * - K85
     - expected failure
     - An ``UPD_WINDOW`` shorter than tRFCab cannot be met after a repayment REFAB
   * - K10
     - weakness
     - WL must be at least 2 cycles, and the register block does not check it
   * - K11
     - weakness
     - The arrival guard that keeps sequence numbers within their span is not reached by any test
   * - K12
     - weakness
     - Refreshes forced at a bank's own deadline are served one bank at a time
   * - K13
     - weakness
     - The port arbiter's combinational path is deep before synthesis
   * - K14
     - weakness
     - Each channel has an in-flight write RAM beyond the two RAMs of the microarchitecture
   * - K15
     - weakness
     - The register-file macro models assume the polarity of the enables, mask bits and read data
   * - K18
     - weakness
     - The testbench checks control outputs in reset only from the second reset cycle
   * - K82
     - weakness
     - The device model does not return to point 0 on a controller reset
   * - K86
     - weakness
     - A row opened for a mode's own queue can wait for its CAS through a long next mode
   * - K87
     - weakness
     - The aging bound limits starvation and is not a latency figure
   * - K88
     - weakness
     - The top-level progress and aging checks do not recognize a refresh forced at a bank's own deadline
   * - K89
     - weakness
     - A postpone limit at or below ``G`` is outside the rule of the refresh settings, and the debt checker then allows ``G + 1``
   * - K91
     - weakness
     - A rise of the derating that stops per-bank refresh while an urgent REFPB waits holds ACTs until the REFAB that replaces it, 35 to 68 cycles in ``test_refresh_derate_during_urgent``, with no bound stated
   * - K92
     - weakness
     - With a pull-in limit of 0, a REFPB can issue at a debt of 0 or below after an all-bank repayment
   * - K20
     - protocol model
     - The scheduler-pipeline model bounds the oldest urgent entry's wait in model cycles only
   * - K21
     - protocol model
     - The Murphi models stop at a write queue of two, and the pipeline model runs in two cut-down settings

Outside release 1.0
-------------------

Inline ECC with an ECC cache, activation counting with refresh management against row hammer, data-link error detection with retry, per-port bandwidth regulators, asynchronous AXI clock bridges and partial-array self-refresh are later work and are not part of release 1.0. The controller has one clock domain, so a reset of that domain is the full reset.
