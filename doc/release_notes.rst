Release notes
=============

Release 1.1
-----------

Release 1.1 is not yet made. It adds inline ECC to release 1.0 (Interface specification, "Inline ECC"). Both builds contain it, and it is off after reset. It waits for the layout of the ECC cache (Known issues, K4).

Inline ECC
~~~~~~~~~~

LPDDR5X x16 devices have no ECC pins, so the check bits are kept in the same devices as the data. Every 64-bit word is protected by a (72,64) SECDED code whose check byte is stored in the last eighth of its row. Software switches the feature on with ``ECC_CTRL.ECC_EN``, a static setting written in the configuration state.

Every data RD is decoded against the check bytes that the devices hold when it issues. A single-bit error is corrected on its way to the port and counted, and corrected data is not written back. A write issues its data WR and later its share of a check WR to the check piece of its ECC group, the eight data pieces of one row that share a check piece. One check WR carries the check bytes of every write of the group whose data WR has issued. Each channel caches the check pieces of 16 groups, so a sequential stream pays about one check CAS for every eight data CASes, and random traffic up to one check CAS per data CAS.

Decoding delays every R beat by one cycle. An idle read to a closed bank returns its first R beat at RL + 15 cycles (at ratio 16 with a tRCD of 9 cycles) when its group is cached, and at RL + 15 + max(tCCD_L, P) when a check RD must go first. The forward progress bound with ECC on is ``B_E``, 432 cycles with the top point's test set and the reset values, against 402 for ``B``.

Registers and interrupt
~~~~~~~~~~~~~~~~~~~~~~~

The fields are given in the Interface specification, "Inline ECC registers", and in ``sw/include/ydm_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 22 20 12 46

   * - Register
     - Offset
     - Access
     - Contents
   * - ECC_CTRL
     - 0x0380
     - RWS
     - ``ECC_EN``, and ``COLHI_POS`` (reset 3), the position of column bit 3
   * - ECC_FILL
     - 0x0384
     - RWS
     - ``FILL_LINES`` (reset 4), return-buffer lines per channel reserved for fills
   * - ECC_INIT
     - 0x0388
     - RWS
     - ``INIT_ROWS`` (reset 262,144), rows of every bank filled with zero at initialization
   * - ECC_INJECT
     - 0x038C
     - RW
     - Inversion of one or two check bits in the next check WR of one channel, for tests of error handlers
   * - ECC_LOG_ADDR[c]
     - 0x03A0 + 0x8 * c
     - RO
     - Column, bank, bank group and row of the first error of channel c
   * - ECC_LOG_INFO[c]
     - 0x03A4 + 0x8 * c
     - W1C, RO
     - Valid, overflow, class, fill flag, word and syndrome of that error
   * - ECC_CNT[c]
     - 0x0800 + 0x20 * c
     - RO
     - Corrected and uncorrectable words, check RDs, cache hits and check WRs of channel c
   * - IRQ_ENABLE, IRQ_STATUS
     - 0x0008, 0x000C
     - RW, W1C
     - Bit 2, ``ECC_UNCORRECTABLE``, set when any channel decodes an uncorrectable word

With ``ECC_EN`` clear the counters and logs stay at zero and ``ECC_UNCORRECTABLE`` is never set.

Address map and capacity
~~~~~~~~~~~~~~~~~~~~~~~~

Column pieces 56 to 62 of every row hold check bytes and column piece 63 is not used. One eighth of the capacity of the devices is therefore given up. With ECC on, column bits 2:0 of a piece come from ``MAP_ROWCOL.COL_POS`` and column bits 5:3 from ``ECC_CTRL.COLHI_POS``. Software places ``COLHI_POS`` at the top three positions of the mapped range (``n - 3`` for devices of ``2^n`` pieces), keeps every other field below it and sets ``MEM_SIZE_MB`` to seven eighths of the capacity of the devices. A piece whose mapped column falls in 56 to 63 gets ``DECERR`` and enters no queue, so a wrong map leaves holes in the address space and never writes over check bytes. At the reset value of ``COLHI_POS`` the columns are those of ECC off, and every eighth piece of a row is such a hole.

.. list-table:: Maps for devices of 2,048 MiB per channel
   :header-rows: 1

   * - Build
     - Devices
     - ``MEM_SIZE_MB``
     - ``COLHI_POS``
     - ``INIT_ROWS``
   * - large
     - 8,192 MiB
     - 7168
     - 24
     - 32768
   * - small
     - 2,048 MiB
     - 1792
     - 22
     - 32768

Initialization
~~~~~~~~~~~~~~

Check bytes hold no valid code after power-up. With ECC on, every initialization therefore ends with a zero fill, which writes rows 0 to ``INIT_ROWS - 1`` of every bank through the ordinary write path, and the controller leaves the configuration state only when every channel has finished it (``CHAN_STATUS.INIT_DONE``). The reset value of ``INIT_ROWS`` covers 18-bit row addresses, so software should program the rows that its devices have. Outside the filled range, software must write whole words before it reads or partly writes, because a read there can return ``SLVERR`` and a partial write there poisons every word that it writes in part and that decodes as uncorrectable.

Partial words
~~~~~~~~~~~~~

A write that writes some but not all bytes of a 64-bit word needs the old bytes of that word. The channel reads them with a fill, which follows the ordinary read rules and sees exactly the writes ahead of its write, merges them and writes those words whole. Such a write is granted only while a line of the channel's fill reserve is free. The reserve is ``FILL_LINES`` lines of the return buffer, and the reads of the ports hold at most ``64 - FILL_LINES`` lines of a channel. To keep the shorter form of the aging bound, the ``RB_QUOTA`` values must add up to at most ``64 - FILL_LINES``. A write that writes every word whole or not at all needs no fill.

The merge step is a pipeline of three stages, so consecutive merges overlap. A merge ends within 4 cycles of its fill's data, and each merge waiting ahead of it adds at most 2 cycles. The arbiter grants nothing while a merge waits to read, for 1 or 2 cycles a merge.

Errors and poison
~~~~~~~~~~~~~~~~~

A fill that finds an uncorrectable word cannot give the merged word a valid code. The word is written with a fixed poison pattern in its check byte, which always decodes as uncorrectable, and stays poisoned until a write of all eight of its bytes. Poisoned data is never written with a valid check byte. The B response of a write is sent when it arrives and is not affected.

.. list-table::
   :header-rows: 1
   :widths: 34 26 40

   * - Event
     - Response
     - Counter, log and interrupt
   * - Read of a needed word with a single-bit error
     - ``OKAY``, corrected data
     - ``ECC_CORRECTED``, log if empty
   * - Read of a needed word that is uncorrectable or poisoned at the devices
     - ``SLVERR`` and zero data on every beat of the piece
     - ``ECC_UNCORRECTABLE``, log if empty, ``IRQ_STATUS.ECC_UNCORRECTABLE``
   * - Fill that finds an uncorrectable word
     - The word is poisoned
     - As for a read, with ``FILL`` in the log
   * - Read forwarded from a queued write in which a needed word is poisoned
     - ``SLVERR`` and zero data on every beat of the piece
     - None

The counters, the log and the interrupt bit are updated within 8 cycles of the last read data of the data RD at the PHY. Data forwarded from a queued write is not decoded.

Measured results
~~~~~~~~~~~~~~~~

The traffic figures were measured with ``ECC_EN`` set on the large build at point 0, at ``8658f0d``. Each is taken over 3,000 cycles from the counters, and the devices start with valid check bytes everywhere and no zero fill runs. Utilization counts check CASes as busy cycles, and under random traffic they take about half of the busy cycles. No target is set for these figures.

.. list-table::
   :header-rows: 1
   :widths: 28 16 14 14 12 16

   * - Traffic
     - Data-bus utilization
     - Check RDs per data RD
     - Check WRs per data WR
     - Make target
     - Test
   * - Sequential 64-byte reads, one port, one channel, refresh running
     - 100%
     - 0.124
     -
     - ``make test``
     - ``test_ecc_sequential_stream``
   * - Sequential 64-byte writes, one port, one channel, refresh running
     - 100%
     -
     - 0.126
     - ``make test``
     - ``test_ecc_sequential_stream``
   * - Six ports, uniform random 64-byte accesses, two reads per write
     - 78.4% to 86.0% per channel
     - 0.998 to 1.008
     - 0.996 to 1.000
     - ``make test``
     - ``test_ecc_random_traffic``

One port streaming sequential 64-byte writes that each leave one byte of one word unwritten keeps 34.0% of channel 0's data bus busy at point 0 with the reset ``FILL_LINES`` of 4, with 0.990 fills per data WR over 4,000 cycles (``make test``, ``test_ecc_partial_stream``, at ``476c005``).

On the small build with RL 12 and tCCD_L 4, ``test_ecc_queue_idle_latency`` (``make test``) measured 27 cycles from the AR handshake to the first R beat for every idle read of a cached group and 31 cycles for every one that needed a check RD. Both are above the 1.0 target of RL + 14 cycles, which applies with ECC off.

With ECC off
~~~~~~~~~~~~

With ``ECC_EN`` clear every added stage is bypassed, and every command, response and cycle at the AXI ports and the PHY interface is that of release 1.0, apart from the faults of release 1.0 mended since (Fixed from release 1.0). The target tests run with ECC off. Run again on the RTL of ``b8aa2a0``, they gave every target figure of release 1.0 (Measured results) unchanged, the misses of K32 and K84 included, with one correction. The switch after self-refresh with a pay-down REFAB at the end of the drain takes 213 cycles, at ``42d2d5a`` as at ``b8aa2a0``, and not the 223 cycles given for release 1.0, which were recorded at ``6d83d6a`` before the release. The ECC logic is present in the netlist whether or not it is used, so the synthesis, layout and gate-level figures of release 1.0 do not carry over. The read fill's path into the ports, which inline ECC had lengthened, starts at flops again, so no read takes a cycle more than in release 1.0 and the large build meets 480 MHz after synthesis (Timing and layout).

Fixed from release 1.0
~~~~~~~~~~~~~~~~~~~~~~

After a drain to the configuration state, a page-policy PRE could issue between ``phy_init_start_o`` and ``phy_init_done_i`` of a following ``CTRL.INIT``, and the timing engine kept the drained banks open across the handshake, which resets the devices. ``test_ecc_zero_fill_again`` found it with ECC on, but the fault does not depend on ECC. PREs are now held from the start of an initialization sequence to its end, and every bank is taken as closed after the handshake (Interface specification, "Initialization").

``CHAN_STATUS.RDQ_EMPTY`` and ``CHAN_STATUS.WRQ_EMPTY`` were both the channel's idle flag, so each read 0 while the other queue held an entry. Each now shows its own queue, and a piece in its grant cycle counts in the queue that it enters (a partial write's fill in the read queue). ``test_ecc_write_queue_status`` found it with ECC on, where software waits for ``WRQ_EMPTY`` before it reads a corrupted piece.

These faults of release 1.0 are also mended, each with a unit test and a top-level test that fails on the RTL before the mend:

* ``OP_LOAD`` waits until no read or write data is in flight, so the data of a RD issued before a switch's load is taken at the ratio and read latency that it was issued with. Before, the data of the drain's last reads could be assembled at the new point's ratio and latency.
* The PHY may delay read data by a fixed number of cycles. The frequency request, PDE and SRE are raised only once the PHY interface expects no more read data, and no assertion checks the exact return cycle.
* A REFAB keeps the round of per-bank refreshes, so no bank loses its turn when REFABs repay a debt.
* An urgent REFPB goes first to a bank that the round still owes, so no bank falls behind the refresh count when a per-bank repayment follows a long PHY hold.
* A PHY update or retraining request that arrives in power-down wakes the channel and is taken once the exit has ended. Before, such a request was acknowledged with the device in power-down, and a retraining request with a row open stopped the channel for good.
* The sequencer's idle count stops for the whole of a PHY update or retraining hold. Before, a power-down entry launched while an acknowledge was high issued once the hold ended, with whatever refresh debt the hold had left.
* The all-bank block of the refresh engine ends once no all-bank refresh is wanted, for example after a fall of the temperature derating.
* ``OP_HOLD`` ends after its cycle and wait, and ``OP_DRAIN`` ends when the queues are empty whatever the refresh debt. ``PAYDOWN_THRESHOLD`` has no effect.
* A row opened for the queue of the other mode holds that mode until its RD or WR and ranks first once the mode has run for tRC, so it gets its CAS within the bound ``B``.
* With inline ECC, a whole write soon after a partial write of the same piece stopped the design on an assertion of the insertion block. The block and the assertion share one rule for which queued writes can take a merge.

Verification
~~~~~~~~~~~~

Inline ECC has unit testbenches of its codec, cache, read side, read queue, zero fill and write check bytes, and top-level tests in which an ECC command check watches every device model (Verification plan, "Inline ECC checks"). ``make formal`` adds the proofs of the codec and a bounded check of the queue hazard rules with ECC on, and ``make mutants`` adds 22 deliberate test bugs on the ECC logic and its fixes, each killed. A clean-clone CI run at ``dc449e7`` passed every step with 531 tests passing, 5 expected failures and 1 unexpected pass (``test_ecc_left_out_again``, whose known issue was then removed), 97.1% line and 97.9% branch coverage and 97 of 97 cover properties (Verification plan, "CI runs").

Timing and layout
~~~~~~~~~~~~~~~~~

With inline ECC built, ``make synth-channel`` gives 509,472 cells and +55.1 ps at the slow corner at ``5c45420``, and ``make synth`` gives 2,426,314 cells for the assembled large build and +41.7 ps at the same revision, both with no failing endpoint. The read fill's path into the ports starts at flops, since the in-order FIFO presents its head from a register and a read fill carries its fill bit from its RD. Every unit of the README's layout table passed ``make pnr-<unit>`` with inline ECC built, the write data path in its fourth attempt, except that the ECC cache's layout is older than its last change (K4). ``make gls`` passed on the netlist of the small build at ``1f5fc9b``, before the sequencer's idle count change, with a top-level test with ECC on, a zero fill and whole and partial writes (README, Gate-level check).

Known issues
~~~~~~~~~~~~

The lines below are those of Known issues that inline ECC adds or that its tests found, and those found in release 1.0's RTL since it was made. K77 of release 1.0 is closed, since its scheduler case meets its ACT share. K84 now stands for one case, a switch requested while a repayment REFAB runs (172 cycles beyond drain and PHY lock against 150). K85 is closed, because the update window now takes in the rest of a refresh in progress as it starts (Interface specification, "Update and retraining"). Every other line of release 1.0 still stands.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Id
     - Class
     - Summary
   * - K4
     - layout miss
     - The ECC cache has changed since its last layout, and the large build is not laid out whole
   * - K93
     - weakness
     - Parts of inline ECC are checked only by an assertion, a unit test or a bounded proof (listed below)
   * - K95
     - weakness
     - A read whose cache line is replaced before it becomes the oldest urgent entry issues a second check RD, which costs bandwidth only
   * - K99
     - weakness
     - The testbench's bound checks compute ``B_E`` and the partial-write term by a form that agrees with the specification only at small ``FILL_LINES``, the reset value included
   * - K100
     - weakness
     - A refresh below the postpone limit can close a row with writes that wait for their check WR
   * - K101
     - target miss
     - Uniform random traffic over every bank keeps 60.7% to 61.3% of each channel's data bus busy in the one stream measured at point 0 with tRRD of 3 cycles, against 65%
   * - K102
     - weakness
     - ``make formal`` proves the harnesses' own statements of the properties, not the modules' concurrent assertions
   * - K103
     - weakness
     - A refresh of the old refresh mode can issue one cycle after a change of the derating takes effect
   * - K104
     - weakness
     - The kept-row bound rests on one urgent change of mode between the ACT and the CAS
   * - K105
     - weakness of the specification
     - With the all-bank fallback off, the debt is one above the postpone limit for up to tPBR2PBR after a per-bank repayment, which one reading of the specification allows
   * - K106
     - weakness of the specification
     - Write mode can hold the channel idle for up to tRFCpb when every queued write waits for a refresh of its bank or behind a row kept for reads
   * - K108
     - weakness
     - Power-down entry can follow a credit that takes the debt to the postpone limit between the launch and the PDE
   * - K109
     - weakness of the specification
     - After an all-bank repayment, the credits of the last REFAB's tRFCab can take the debt above the postpone limit before any refresh may issue
   * - K110
     - weakness of the specification
     - A retraining acknowledge can come before the last PREA has had its tRPab

K93 lists these limits of the design:

* ``make formal`` checks the queue hazard rules with ECC on to a bounded depth of 12 cycles.
* The ECC cache keeps its 8,192 bits in flops.
* The check WR payload FIFO has 8 entries and relies on the scheduler waiting while ``ecc_wr_ready_o`` is low.
* A check WR at the head of the in-order FIFO relies on the write-to-read turnaround for its one update cycle.
* Overlapping merges are shown by the merge step's unit test only.
* The poison bits are kept twice, in the merge step for forwards and in the check byte store for check WRs, and each copy is checked only by an assertion or a unit test.

Outside release 1.1
~~~~~~~~~~~~~~~~~~~

Inline ECC is the first item of the later work. Activation counting with refresh management, data-link error detection with retry, per-port bandwidth regulators, asynchronous AXI clock bridges and partial-array self-refresh are not part of release 1.1.

Release 1.0
-----------

Yarker-DMC 1.0 is the first release of the four-channel LPDDR5X-class memory controller for x16 devices, at revision ``42d2d5a``, whose RTL is that of ``919a65c``. It is written in SystemVerilog for ASAP7 with one 480 MHz clock and takes six 256-bit AXI4 ports down to a command-level PHY interface of the project's own design. The ports, registers and protocol are given in the Interface specification, which is the reference for verification.

Contents
~~~~~~~~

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
~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~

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
~~~~~~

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
~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~

Inline ECC with an ECC cache, activation counting with refresh management against row hammer, data-link error detection with retry, per-port bandwidth regulators, asynchronous AXI clock bridges and partial-array self-refresh are later work and are not part of release 1.0. The controller has one clock domain, so a reset of that domain is the full reset.
