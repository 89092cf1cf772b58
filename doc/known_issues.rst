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
   * - K4
     - ``make pnr`` has not passed on every unit of ``PNR_UNITS``
     - The operating-point coordinator, the counters, the refresh engine, the address map, the B response FIFO, the sequencer, the W staging, the burst splitter and the port arbiter pass every layout check (README, Layout). The tag table (``make pnr-port_tags``, 27,803 cells) was stopped in the first pass of detailed routing with 5,029 violations, the R sequencer (``make pnr-port_rseq``) ran out of memory in detailed routing with the router at 10.5 GB, and the read return path (``make pnr-rdret``) was stopped after its first routing pass left 1,564 violations. The timing engine, the PHY interface, the write data path, the registers and the scheduler and queues at their reduced depths have not been laid out. The large build is timed by ``make synth`` but not laid out whole.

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
   * - K76
     - ``test_qos_aging``
     - A write waited 1,081 cycles in its queue against the test's bound of twice the age cap (1,024). That bound is the test's own and is not the specification's, which bounds the wait of the oldest urgent entry (Scheduler, "Forward progress bound") and lets a chain of older urgent entries add up. The test has not been rewritten to the specification's bound, so it is not known whether the wait breaks it.
   * - K77
     - ``test_sched_activate_share``
     - Scheduler unit case of uniform random traffic at an age cap of 512 cycles: 0.775 of the ACT opportunities are used against the case's 0.81. At that cap urgent entries of both queues alternate the modes. The top-level target test programs the recommended age cap of 2,048 and meets its target.
   * - K75
     - ``test_switch_full_queues``, ``test_temp_derate_steps``, ``test_progress_derated_hold``
     - The refresh debt counted from the command log passes the postpone limit outside a PHY hold, against the specification's refresh rule. In ``test_switch_full_queues`` (large build) channel 2 waits about 1,050 cycles at the switch join for channel 0's drain, and its debt reaches 10 against a limit of 8. In channel 0 a row of bank 0 opened for a read is kept for its CAS through one long write mode, which the refilled write queue keeps above its low watermark, so the bank 0 writes drain last, one per row cycle. This follows the mode and kept-row rules, and a change of policy has not been made. In ``test_temp_derate_steps`` a temperature MRR is delayed by about 540 cycles behind refreshes at the limit, so two reads come 178 cycles apart against the test's 700 plus or minus 200. In ``test_progress_derated_hold`` the all-bank repayment after a 2,000-cycle hold at 4x derating, one PREA and REFAB every 167 cycles, leaves the debt two credits above the limit before tRFCab allows the next REFAB. Two earlier faults of the same kind are fixed: power-down entered while the debt was at the limit, and an urgent REFPB that waited for ever on a bank that a queue ACT opened in the cycle in which the refresh engine chose it (a channel deadlock, scheduler case ``urgent_refpb_on_row_opened_under_it``).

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
     - Mapped alone (``make synth-port_arb``) it is about 20 cells and 760 ps from its inputs to its outputs, with 487 ps of slack under the port budgets. It passes in the channel as well, because the fast activate now leaves from the registered grant and the quota flags are registered.
   * - K14
     - Each channel has a 32 x 576 in-flight write RAM in addition to the two RAMs of the architecture's RAM table
     - It holds write data between the buffer read and the serializer for write latencies up to 63 cycles.
   * - K15
     - The simulation models of the ASAP7 register-file macros take the enables and mask bits as active high and the read data as held while the read enable is low
     - The platform's Verilog models do not match their own LEF and Liberty pin names, and the Liberty files give no polarity.
   * - K18
     - The testbench checks that control outputs are low in reset only from the second reset cycle
     - The simulator models the asynchronous reset by its falling edge. Under a random initial state the internal reset net can start low and never fall, so flops are reset only at the first clock edge in reset.
   * - K78
     - Per-bank refresh cannot keep up at 4x derating with the project's test sets
     - At 4x derating tREFIpb is about 29 cycles at the top point, shorter than tPBR2PBR (44 cycles), so per-bank refresh falls behind and the debt rises until the all-bank fallback after ``FALLBACK_CYCLES``. The tests of a long hold at 4x derating therefore use all-bank refresh. The specification does not yet state that per-bank refresh needs tPBR2PBR no longer than the derated tREFIpb.
   * - K79
     - A temperature read that falls due in power-down is not specified
     - With ``TEMP_INTERVAL`` 700 and power-down after 64 idle cycles, temperature reads were seen up to 5,025 cycles apart across power-downs. ``test_temp_derate_steps`` checks the spacing only where no power-down lies between two reads.
   * - K80
     - The progress check of the top-level tests gives reads no deadline and approximates the refresh term
     - A read's arrival in the queue cannot be seen at the ports, so only writes are held to the bound, from their B handshake. A refresh forced at a bank's own deadline below the postpone limit is counted only through the time since the previous refresh.
   * - K81
     - The reference model loses the tie between the bytes of one write when writes retire in an order it has not yet seen
     - Each byte then keeps its own set of allowed values, so a read that mixes bytes of two such writes in one piece is accepted.
   * - K82
     - The device model does not return to point 0 on a controller reset
     - The reset tests move it to point 0 when the next initialization starts, as the specification's reset section states.

Model checking
--------------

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

