Known issues
============

This list holds every missing feature, failing test, missed target and known weakness of the current state, one line each with its reason. A failing test stays in the suite. It is marked as an expected failure that names its line here, so ``make test`` still runs it and reports it without failing.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K1
     - ``make coverage`` (90% of lines and branches, cover points of the verification plan)
     - Not built. Coverage comes once every unit runs at the top level.
   * - K2
     - ``make formal`` (SymbiYosys proof of the queues and hazard tracker at 4 entries, 2 banks and 3 address bits with shadow arrival tags)
     - Not built. The queue RTL is parameterized to the formal size and its properties are written as single-expression assertions for the proof.
   * - K3
     - ``make mutants`` in CI
     - The table of 30 deliberate test bugs is drawn and committed (``dv/mutants/table.csv``), and ``dv/mutants/run.py`` applies them. They are not yet run in CI.
   * - K4
     - ``make pnr`` and timing sign-off
     - Layout has not been run. A run of the whole large build (``make synth``) had not reached technology mapping after 90 minutes and was stopped, so the large build is timed unit by unit (``make synth-units``), and a channel fails setup at the slow corner (K40, K41).
   * - K5
     - The CI targets take longer than the ten-minute aim
     - On an eight-core machine shared with other builds, the Verilator lint of the large build took about 2.5 minutes, its Yosys elaboration about 11 minutes and ``make test`` about half an hour. The large-build elaboration flattens the design before ``check``, and each top-level build is compiled once and shared by its tests.

Failing tests
-------------

Each test below fails and stays in the suite as an expected failure of ``make test``. The case of each is kept with its command log under ``build/sim`` when the test runs.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K30
     - ``test_random_mixed[large]``
     - Hang. With seed 2 one channel repeats ACT and PRE to the same rows without any RD or WR from about cycle 1,000, so its queued pieces are never served and the watchdog stops the test. The cause in the scheduler or the hazard tracker is not found yet. The small build passes the same test.
   * - K31
     - ``test_errors[large]``
     - Hang. With seed 2 one channel stops issuing RD and WR after cycle 902 with 41 writes and 38 reads outstanding to one page, and only refreshes that bank. Cause not found yet, likely the same as K30.
   * - K32
     - ``test_target_idle_latency``
     - Target missed. The idle read to a closed bank takes 26 cycles from the AR handshake to the first R beat in 21 of 23 samples, but 29 cycles when a per-bank refresh of another bank issues just after the AR handshake and the fast-path ACT then waits for tPBR2ACT. The target is RL + 14 = 26 cycles.
   * - K33
     - ``test_target_random``
     - Target missed. Six ports with uniform random 64-byte accesses, two reads per write, reach 53.7% to 54.5% data-bus utilization per channel over 20,116 cycles against the target of 65%.
   * - K34
     - ``test_phy_bringup``
     - Testbench fault. This early bring-up test drives ``ydm_top`` directly, starts its clock at time 0 and drives reset low without a falling edge, so under the random initial state the first clock edge meets flops that were never reset and an assertion stops the simulation. The top-level tests hold the core clock until reset has been applied and are not affected.

Design weaknesses
-----------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K10
     - Write latency (WL) must be at least 2 cycles
     - The write data of a WR is fetched from the write data buffer in the cycle after the WR.
   * - K11
     - Arrival order from sequence numbers is exact only while the queued entries span fewer than 8,192 arrivals
     - Sequence numbers are 14 bits and wrap. The age cap keeps the span far below that limit, but no assertion bounds it in the product.
   * - K12
     - Refreshes forced at a bank's own deadline are served one bank at a time
     - Several banks falling due in one interval take about tRP + tPBR2PBR + 3 cycles each.
   * - K13
     - The port arbiter is about 34 gate levels deep before synthesis
     - Mapped alone (``make synth-port_arb``) it is about 20 cells and 760 ps from its inputs to its outputs, with 487 ps of slack under the port budgets. It passes in the channel as well, because the fast activate now leaves from the registered grant and the quota flags are registered.
   * - K14
     - Each channel has a 32 x 576 in-flight write RAM in addition to the two RAMs of the architecture's RAM table
     - It holds write data between the buffer read and the serializer for write latencies up to 63 cycles.
   * - K15
     - The simulation models of the ASAP7 register-file macros take the enables and mask bits as active high and the read data as held while the read enable is low
     - The platform's Verilog models do not match their own LEF and Liberty pin names, and the Liberty files give no polarity.
   * - K16
     - ``ydm_regs.sv`` and ``ydm_sched.sv`` are longer than about 600 lines of logic
     - The register field functions and the slot packing can move into modules of their own.
   * - K17
     - Refresh debt accrues while the controller is in the configuration state when ``REF_CTRL.ENABLE`` is set before initialization
     - The refresh engine is held quiet until initialization completes but keeps counting credits, so it starts far above the postpone limit and refreshes back to back for thousands of cycles, which delays self-refresh entry and the hold step of a switch. The top-level tests enable refresh after initialization.
   * - K18
     - The testbench checks that control outputs are low in reset only from the second reset cycle
     - The simulator models the asynchronous reset by its falling edge. Under a random initial state the internal reset net can start low and never fall, so flops are reset only at the first clock edge in reset.

Timing
------

Figures are setup slack at the slow corner (WC) on the synthesized netlist, with ideal clocks and no wire parasitics, from ``make synth-channel`` at large parameters.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K40
     - The scheduler's stage 2 and insertion stage 2 do not fit in one cycle: worst slack -559.3 ps, 20,131 failing endpoints in the read and write queues, the scheduler, insertion and refresh
     - The worst path starts at the sequencer's command register, passes the command check and the maintenance and ACT masks of the scheduler, the 64-entry ACT pick, the fast-activate and maintenance decisions and the CAS pick, and reaches the WAR vectors of the write queue through insertion stage 2, which takes the picks of the same cycle. Not fixed.
   * - K41
     - The write data buffer RAM write address and the forward engine fail by -486.1 ps and -319.7 ps (143 endpoints)
     - They are the end of the K40 path: the slot chosen in insertion stage 2 drives the register-file macros in the cycle it is decided. Registering the buffer write in ``ydm_wrdata`` needs a bypass for a forward copy that reads the slot in the next cycle, and was not done.

Model checking
--------------

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K20
     - The Murphi models check that the queues always drain, not that an urgent entry issues within the age cap
     - The starvation bound of the second review's case R2 is left to simulation. The models do not reach a livelock for it at their size.
   * - K21
     - The Murphi models stop at a write queue of two entries
     - A write queue of three does not finish within five minutes (``doc/protocol_models.rst``).
