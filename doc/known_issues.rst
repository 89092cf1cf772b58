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
     - ``make pnr`` and timing sign-off
     - The channel fails setup at the slow corner after synthesis (K46), and the large build has not been laid out. The operating-point coordinator, the counters and the refresh engine pass every layout check alone (README). The other units of ``PNR_UNITS`` have not been laid out.
   * - K5
     - CI time on two cores has not been measured for the current suite
     - A clean-clone run of ``.ci/run`` on eight cores took 1,184 s and 6,592 s of CPU with every step passing, beside other builds on the machine: 105 s for ``make lint`` and 437 s for ``make elab`` (both beside the tests), 726 s for ``make test``, 17 s for ``make coverage``, 185 s for ``make formal`` and 256 s for ``make mutants``. The run pinned to two cores (3,146 s) was made before 25 top-level tests were added. By CPU time the current suite needs about an hour on two cores.
   * - K71
     - Gate-level check of a synthesized netlist
     - The release check that runs one top-level test on the synthesized netlist and starts it from X in Icarus, checking that every control output is known after reset, has not been built.

Failing tests
-------------

Each test below fails and stays in the suite as an expected failure of ``make test``. The case of each is kept with its command log under ``build/sim`` when the test runs.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K31
     - ``test_errors[large]``
     - Testbench limit. With seed 2 every piece of channel 3 falls in one 64-byte block range of bank 15, row 3, and at cycle 1,074 the reference model stops with "search limit reached, too many writes in flight to one block". The controller keeps issuing commands up to that point. The earlier hang of this test (no RD or WR after cycle 902) was a read-mode lock kept on a queue slot that a new, held read had taken, and it is fixed.
   * - K32
     - ``test_target_idle_latency``
     - Target missed. The idle read to a closed bank takes 26 cycles from the AR handshake to the first R beat in 29 of 30 samples, but 29 cycles in one, in which a REFPB of another bank below the postpone limit issues in the cycle of the AR handshake. That refresh was decided a cycle before the read could be seen, and the read's ACT then waits for tPBR2ACT. Refreshes that would issue after the handshake are held for the read. The target is RL + 14 = 26 cycles.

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
   * - K45
     - The device model's refresh count allows a lag of 8 rounds of 16 refreshes at every postpone limit
     - The allowance is the postpone limit plus the hold headroom that the 144-interval window leaves, and the two always add up to 128 credits. Debt that a controller dropped at a self-refresh exit goes unseen while it and the debt still owed stay within that allowance, so ``test_review_sr_debt`` (largest lag 4 rounds with seed 1) no longer shows on its own that debt kept through self-refresh is repaid.
   * - K73
     - The scheduler can still repeat ACT and PRE to one bank without a CAS when refresh is pulled in more often
     - With the refresh debt held at zero until initialization completes (the fix for K63), ``test_points_traffic`` stops on ``acts_without_cas_a`` in channel 0, bank 7, and ``test_switch_storm_hold[small]`` finds two switches with no AXI handshake between them on one port. Both pass with the earlier debt rule, which the RTL keeps. The cause has not been analysed. It is probably the livelock of K48 reached through different refresh timing.
   * - K74
     - Cover point CP6 (a switch requested with full write queues and refresh debt at its limit) was missed in the last full run
     - ``test_switch_full_queues`` checks from the counters that the write queue reached its 48 entries and that the debt was at the limit at the switch request, and it passes, but the cover property needs both in the exact cycle in which the sequencer starts the switch. Since insertion stage 2 decides from registered state, the two no longer meet in that cycle. Which of them is missing there has not been analysed.

Timing
------

Figures are setup slack at the slow corner (WC) on the synthesized netlist, with ideal clocks and no wire parasitics, from ``make synth-channel`` at large parameters and, for paths through the top-level glue, from ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Item
     - Reason
   * - K46
     - The scheduler's write CAS pick and the modes' lock registers do not fit in one cycle behind the merge and forward block: worst slack -238.5 ps, 1,254 failing endpoints
     - The path starts at insertion's stage 2 valid, passes the merge and forward decision that blocks a write from the CAS pick (``wr_cas_block``), the write CAS candidates and pick, and ends in the read and write modes' lock registers (34 endpoints, -238.5 ps) and in the write queue's entry updates (1,220 endpoints, -28.0 ps). Giving the modes the picks a cycle late brought the channel to -11.4 ps, but lowered the utilization of the scheduler's ``random_traffic_activate_share`` case from 0.634 to 0.590, so it was not kept. Deciding the block from stage 1 state, a cycle ahead, has not been tried. This is the second round of fixes on this path (-816.2 ps before it).
   * - K70
     - Paths through the top-level glue have not been timed since the channel's refresh hold was changed
     - The assembled ``make synth`` run (-1,576.8 ps) showed the AR address maps at the top feeding the channels' refresh hold in the handshake cycle. The channel now registers its own read indication (``read_soon_i``, +1,636.4 ps of slack to that register) and uses only the AR handshake of any port in that cycle (``read_any_i``, +216.3 ps in ``make synth-channel``), but the assembly has not been run again. A map setting bit drove 180 loads without buffers before placement in that run.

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
   * - K50
     - The scheduler-pipeline Murphi model keeps the earlier rule for a pick in the cycle of insertion stage 2
     - The model lets stage 2 see the picks of its own cycle (a write picked then counts as gone, and a hold on it starts released). The RTL now decides stage 2 from registered state and clears such a dependency of the new entry one cycle later, and it refuses new forwards and merges into an aged or held-on write. The queue proof (``make formal``) and the unit and top-level tests cover the RTL rule, but the model has not been updated or run for it.

