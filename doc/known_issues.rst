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
   * - K3
     - ``make mutants`` in CI
     - The table of 30 deliberate test bugs is drawn and committed (``dv/mutants/table.csv``), and ``dv/mutants/run.py`` applies them. They are not yet run in CI.
   * - K4
     - ``make pnr`` and timing sign-off
     - Synthesis and layout are set up in ``syn/`` but not signed off. No timing figure is claimed.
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
     - Target missed. The idle read to a closed bank takes 26 cycles from the AR handshake to the first R beat in 22 of 23 samples. In the other, a per-bank refresh of another bank below the postpone limit is issued in the cycle of the AR handshake, so the fast-path ACT would fall inside tPBR2ACT, and the read takes 30 cycles through the queue. Refreshes that would issue after the handshake are held until the read's ACT, but this one was decided a cycle before the read could be seen. The target is RL + 14 = 26 cycles.
   * - K33
     - ``test_target_random``
     - Target missed. Six ports with uniform random 64-byte accesses, two reads per write, reach 55.0% to 56.1% data-bus utilization per channel over 20,116 cycles at point 0 (tRRD 2, tFAW 10) against the target of 65%. The channels use 76.7% to 80.4% of the ACT opportunities that tRRD and tFAW allow, but issue about 13% more ACTs than RD and WR commands, so some rows are opened and closed without a CAS. Every master offers an AR or an AW in every cycle of the window and the controller holds it off in 82% to 92% of them, so the limit is in the controller. These figures were measured while refresh credits still accrued before initialization, and each channel issued 252 refreshes in the window against 172 credits. They have not been measured since that fault was fixed.

   * - K36
     - ``test_switch_storm[large]``
     - Hang, likely the same as K30. With seed 2 the 12th switch never reaches its frequency handshake: channel 3 stops issuing RD and WR in the drain after cycle 21,415 and repeats ACT and PRE to rows of banks 4 and 8, while channels 0 to 2 wait at the join after their mode-register writes. The waiting channels issue no refresh, so the device model stops the test when bank 3 of channel 0 misses its window in cycle 36,094. This was seen while refresh credits still accrued before initialization.
   * - K40
     - ``test_switch_in_self_refresh[large]``
     - Self-refresh is never entered. Idle channel 0 of the large build leaves power-down every 178 cycles for refreshes, and no SRE follows within 6,300 idle cycles with ``SR_IDLE`` of 300. This was seen while refresh credits still accrued before initialization and has not been run since that fault was fixed.
   * - K41
     - ``test_switch_full_queues``
     - Target missed while refresh credits still accrued before initialization, not run since that fault was fixed. The refresh debt is already 100 credits when the switch is requested, against a postpone limit of 8, so the channels pay refreshes for about 5,200 cycles between the drain and the frequency handshake, and the first command at the new point comes 5,251 cycles beyond the drain and the PHY lock (target 150).
   * - K43
     - ``test_points_traffic``
     - With seed 1, after the switch to point 3 (4 beats per cycle), bank 11 alternates ACT and PRE between rows 0x33a and 0xf28 with no RD or WR from cycle 4,463, and the scheduler's assertion ``acts_without_cas_a`` stops the simulation in cycle 4,704.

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
     - Sequence numbers are 14 bits and wrap. The assertion ``seq_span_a`` in ``ydm_txq`` checks in every simulation that no queued entry is 8,192 or more arrivals older than the newest piece. That the age cap keeps the span below the limit is checked only there and is not proved.
   * - K12
     - Refreshes forced at a bank's own deadline are served one bank at a time
     - Several banks falling due in one interval take about tRP + tPBR2PBR + 3 cycles each.
   * - K13
     - The port arbiter is about 34 gate levels deep before synthesis
     - Above the budget of one 32-bit add and a mux per stage. It has not been timed.
   * - K14
     - Each channel has a 32 x 576 in-flight write RAM in addition to the two RAMs of the architecture's RAM table
     - It holds write data between the buffer read and the serializer for write latencies up to 63 cycles.
   * - K15
     - The simulation models of the ASAP7 register-file macros take the enables and mask bits as active high and the read data as held while the read enable is low
     - The platform's Verilog models do not match their own LEF and Liberty pin names, and the Liberty files give no polarity.
   * - K16
     - ``ydm_sched.sv`` is longer than about 600 lines of logic
     - The slot packing can move into a module of its own.
   * - K18
     - The testbench checks that control outputs are low in reset only from the second reset cycle
     - The simulator models the asynchronous reset by its falling edge. Under a random initial state the internal reset net can start low and never fall, so flops are reset only at the first clock edge in reset.
   * - K19
     - A queued write can wait without bound while reads forward from it or full writes merge into it
     - Each forward pins the latest write to its address until the copy is done, and a forward or merge decided in a cycle blocks that cycle's pick of the write. Reads to the address that arrive every other cycle and are forwarded, or full writes that merge, keep the write from issuing past the age cap, because urgency does not stop forwards or merges. The ``wait`` task of ``make formal`` finds such a trace (an entry waiting more than 32 cycles under fair picks), and the run expects that failure.
   * - K44
     - The device model's refresh count allows a lag of 8 rounds of 16 refreshes at every postpone limit
     - The allowance is the postpone limit plus the hold headroom that the 144-interval window leaves, and the two always add up to 128 credits. Debt that a controller dropped at a self-refresh exit goes unseen while it and the debt still owed stay within that allowance, so ``test_review_sr_debt`` (largest lag 4 rounds with seed 1) no longer shows on its own that debt kept through self-refresh is repaid.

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
