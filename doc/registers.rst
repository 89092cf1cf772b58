Registers
=========

The register block is an APB4 slave with a 16-bit address and 32-bit data, clocked by ``clk_i``.
It holds the four programmed timing sets, the address map, the port, scheduler, refresh, power
and PHY settings, the sequence table and its entry points, the control and status registers and
a read-back window onto the per-channel counters.

APB access
----------

Every transfer completes in its access phase: PREADY is asserted in the access phase and never
outside it, so there are no wait states. Read data and the error response are formed in the
setup phase, and a write takes effect at the end of the access phase. Address bits [1:0] are
ignored. PPROT is ignored.

PSTRB is honoured on writes. A byte lane whose strobe is low keeps its old value, and a pulse or
write-1-to-clear bit acts only when its byte lane is strobed.

PSLVERR is asserted, and the transfer has no effect, for:

* an address that is not in the register map (reads and writes);
* a write to a read-only register (BUILD, CHAN_STATUS, the counter registers);
* a write to a static register (the MAP and PORT registers) while the controller is not in the
  configuration state.

The configuration state is sampled in the access phase. Reserved bits read as zero and ignore
writes. Reads have no side effects.

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - Type
     - Behaviour
   * - RW
     - Read and write.
   * - RWS
     - Read and write, but writable only in the configuration state (static setting).
   * - RO
     - Read only. A write to a register that has only RO fields returns PSLVERR.
   * - W1C
     - Read the state, write 1 to clear. An event in the cycle of the clear wins.
   * - W1P
     - Write 1 for a one-cycle pulse in the cycle after the access phase. Reads as 0.

Register summary
----------------

Offsets are byte addresses. Where a reset value depends on the build, the large build is given
first and the small build second. CHAN_STATUS and the counter registers exist for channels below
``NUM_CHANNELS``, and PORT registers for ports below ``NUM_PORTS``. The others are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 22 22 10 24 22

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - CTRL
     - W1P, RW
     - 0x0000_0000
     - requests and switch point
   * - 0x0004
     - STATUS
     - RO, W1C
     - from inputs
     - global state
   * - 0x0008
     - IRQ_ENABLE
     - RW
     - 0x0000_0000
     - interrupt enables
   * - 0x000C
     - IRQ_STATUS
     - W1C
     - 0x0000_0000
     - interrupt status
   * - 0x0010
     - BUILD
     - RO
     - 0x3040_0604 / 0x1820_0201
     - build parameters
   * - 0x0020 + 0x4 * c
     - CHAN_STATUS[c]
     - RO
     - from inputs
     - channel state
   * - 0x0100 + 0x40 * p + 0x4 * w
     - TSET[p]_[w]
     - RW
     - see below
     - timing set of point p, words 0 to 7
   * - 0x0200
     - MAP_CHAN
     - RWS
     - 0x0000_0B0A
     - channel bit positions
   * - 0x0204
     - MAP_BANK
     - RWS
     - 0x0908_0706
     - bank group and bank bit positions
   * - 0x0208
     - MAP_ROWCOL
     - RWS
     - 0x0000_0C00 / 0x0000_0A00
     - row and column positions
   * - 0x020C
     - MAP_XOR
     - RWS
     - 0x0F0E_0D0C / 0x0D0C_0B0A
     - bank hash bit positions
   * - 0x0210
     - MAP_XOR_EN
     - RWS
     - 0x0000_0000
     - bank hash enables
   * - 0x0214
     - MAP_SIZE
     - RWS
     - 0x0000_2000 / 0x0000_0800
     - memory size
   * - 0x0240 + 0x4 * n
     - PORT[n]
     - RWS
     - 0x0000_4000
     - settings of port n
   * - 0x0280
     - SCHED_WM
     - RW
     - 0x0008_0C24 / 0x0008_0612
     - write watermarks and batch
   * - 0x0284
     - SCHED_AGE
     - RW
     - 0x0000_0200
     - age cap
   * - 0x0288
     - SCHED_PAGE
     - RW
     - 0x4004_1012
     - page policy
   * - 0x02C0
     - REF_CTRL
     - RW
     - 0x0408_2002
     - refresh control and debt limits
   * - 0x02C4
     - REF_FALLBACK
     - RW
     - 0x0000_1000
     - all-bank fallback time
   * - 0x02C8
     - REF_TEMP
     - RW
     - 0x0007_5300
     - temperature read interval
   * - 0x02CC
     - REF_TEMP_MR
     - RW
     - 0x0000_0704
     - temperature mode register
   * - 0x02D0
     - REF_DERATE
     - RW
     - 0x0000_0000
     - derating table
   * - 0x02D4
     - REF_CAL
     - RW
     - 0x0007_5300
     - periodic calibration
   * - 0x0300
     - POWER_CTRL
     - RW
     - 0x0000_0000
     - power-down and self-refresh enables
   * - 0x0304
     - POWER_PD_IDLE
     - RW
     - 0x0000_0040
     - power-down idle time
   * - 0x0308
     - POWER_SR_IDLE
     - RW
     - 0x0000_4000
     - self-refresh idle time
   * - 0x0310
     - PHY_UPD
     - RW
     - 0x0000_0200
     - update grant window
   * - 0x0314
     - PHY_LOCK
     - RW
     - 0x0000_1000
     - frequency lock timeout
   * - 0x0340
     - SEQ_ENTRY0
     - RW
     - 0x0000_0000
     - entry points of INIT, SWITCH, PDE, PDX
   * - 0x0344
     - SEQ_ENTRY1
     - RW
     - 0x0000_0000
     - entry points of SRE, SRX
   * - 0x0400 + 0x4 * i
     - SEQ_TABLE[i]
     - RW
     - 0xF000_0000
     - sequence instruction i, 0 to 63
   * - 0x1000 + 0x100 * c + 0x4 * k
     - CNT[c]_*
     - RO
     - 0x0000_0000
     - counters of channel c, words 0 to 13

Control and status
------------------

CTRL requests are pulses to the operating-point coordinator and the counters. SWITCH_POINT is
held in the register and presented with the SWITCH pulse, so one write can carry both. A switch
requested while a sequence runs is ignored by the coordinator and reported in SWITCH_IGNORED.

.. list-table:: CTRL (0x0000)
   :header-rows: 1
   :widths: 10 22 10 10 48

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - INIT
     - W1P
     - 0
     - Start initialization on every channel.
   * - 1
     - SWITCH
     - W1P
     - 0
     - Switch every channel to operating point SWITCH_POINT.
   * - 2
     - DRAIN
     - W1P
     - 0
     - Drain the controller and return to the configuration state.
   * - 3
     - SNAPSHOT
     - W1P
     - 0
     - Copy every live counter of every channel into the counter registers.
   * - 4
     - COUNTER_CLEAR
     - W1P
     - 0
     - Zero the live counters and peaks of every channel.
   * - 9:8
     - SWITCH_POINT
     - RW
     - 0
     - Target operating point of a switch.

.. list-table:: STATUS (0x0004)
   :header-rows: 1
   :widths: 10 22 10 10 48

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - CFG_STATE
     - RO
     - 1
     - The controller is in the configuration state.
   * - 1
     - SWITCH_BUSY
     - RO
     - 0
     - An operating-point switch is running.
   * - 2
     - SWITCH_IGNORED
     - W1C
     - 0
     - A switch request was ignored. This is the bit IRQ_STATUS.SWITCH_IGNORED.
   * - 5:4
     - CUR_POINT
     - RO
     - 0
     - Current operating point.

.. list-table:: IRQ_ENABLE (0x0008) and IRQ_STATUS (0x000C)
   :header-rows: 1
   :widths: 10 22 10 10 48

   * - Bits
     - Field
     - Access
     - Reset
     - Description
   * - 0
     - SWITCH_DONE
     - RW / W1C
     - 0
     - Set when SWITCH_BUSY falls, at the end of a switch.
   * - 1
     - SWITCH_IGNORED
     - RW / W1C
     - 0
     - Set when the coordinator's switch-ignored flag rises.

The interrupt output ``irq_o`` is the level OR of IRQ_STATUS and IRQ_ENABLE, bit by bit.

.. list-table:: BUILD (0x0010)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Bits
     - Field
     - Access
     - Description
   * - 7:0
     - CHANNELS
     - RO
     - ``NUM_CHANNELS`` (4 or 1).
   * - 15:8
     - PORTS
     - RO
     - ``NUM_PORTS`` (6 or 2).
   * - 23:16
     - RDQ_DEPTH
     - RO
     - Read queue entries per channel (64 or 32).
   * - 31:24
     - WRQ_DEPTH
     - RO
     - Write queue entries per channel (48 or 24).

.. list-table:: CHAN_STATUS[c] (0x0020 + 0x4 * c)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - INIT_DONE
     - RO
     - The channel has completed initialization.
   * - 1
     - SEQ_BUSY
     - RO
     - The channel's sequencer is running.
   * - 3:2
     - POWER
     - RO
     - Power state: 0 active, 1 power-down, 2 self-refresh.
   * - 5:4
     - POINT
     - RO
     - Operating point of the channel's active timing set.
   * - 6
     - SWITCH_IGNORED
     - RO
     - The channel's own switch-ignored flag.
   * - 7
     - RDQ_EMPTY
     - RO
     - The read queue is empty.
   * - 8
     - WRQ_EMPTY
     - RO
     - The write queue is empty.

Timing sets
-----------

Each of the four operating points has its own timing set of eight words. A set can be written at
any time. The channels copy a set into their active timing set only at the sequencer's load step,
so a write to the set of the current point has no effect until the next switch to that point.
Every value is in controller cycles of the operating point. All four sets reset to the same
values.

.. list-table:: TSET[p] words (0x0100 + 0x40 * p)
   :header-rows: 1
   :widths: 10 10 20 10 50

   * - Word
     - Bits
     - Field
     - Reset
     - Description
   * - 0
     - 7:0
     - T_RCD
     - 9
     - ACT to CAS.
   * - 0
     - 15:8
     - T_RP
     - 9
     - Per-bank precharge.
   * - 0
     - 23:16
     - T_RPAB
     - 11
     - All-bank precharge.
   * - 0
     - 31:24
     - T_RAS
     - 21
     - ACT to PRE.
   * - 1
     - 7:0
     - T_RC
     - 30
     - ACT to ACT, same bank.
   * - 1
     - 15:8
     - T_RRD
     - 3
     - ACT to ACT, different banks.
   * - 1
     - 23:16
     - T_FAW
     - 10
     - Four-activate window.
   * - 1
     - 31:24
     - T_CCD_S
     - 2
     - CAS to CAS, different bank groups.
   * - 2
     - 7:0
     - T_CCD_L
     - 4
     - CAS to CAS, same bank group.
   * - 2
     - 15:8
     - T_WTR_S
     - 3
     - Write to read, different bank groups.
   * - 2
     - 23:16
     - T_WTR_L
     - 6
     - Write to read, same bank group.
   * - 2
     - 31:24
     - T_RTW
     - 10
     - Read to write.
   * - 3
     - 7:0
     - T_WR
     - 17
     - Write recovery.
   * - 3
     - 15:8
     - T_RTP
     - 4
     - Read to precharge.
   * - 3
     - 23:16
     - T_PPD
     - 2
     - Precharge to precharge.
   * - 3
     - 31:24
     - T_RFCPB
     - 68
     - Per-bank refresh cycle.
   * - 4
     - 7:0
     - T_RFCAB
     - 135
     - All-bank refresh cycle.
   * - 4
     - 15:8
     - T_PBR2ACT
     - 4
     - Per-bank refresh to ACT of another bank.
   * - 4
     - 23:16
     - T_PBR2PBR
     - 44
     - Per-bank refresh to per-bank refresh.
   * - 4
     - 31:24
     - T_MRW
     - 5
     - Mode-register write cycle.
   * - 5
     - 7:0
     - T_MRR
     - 4
     - Mode-register read cycle.
   * - 5
     - 15:8
     - T_MRD
     - 7
     - Mode-register write to any other command.
   * - 5
     - 23:16
     - T_XP
     - 4
     - Power-down exit.
   * - 5
     - 31:24
     - T_CKE
     - 4
     - Minimum time in power-down.
   * - 6
     - 9:0
     - T_XSR
     - 139
     - Self-refresh exit.
   * - 6
     - 23:16
     - T_SR
     - 8
     - Minimum time in self-refresh.
   * - 6
     - 25:24
     - RATIO
     - 0
     - Data beats per controller cycle: 0 for 16, 1 for 8, 2 for 4. The value 3 is reserved.
   * - 7
     - 15:0
     - T_REFI
     - 1872
     - Refresh interval. The per-bank interval is T_REFI / 16.
   * - 7
     - 21:16
     - RL
     - 12
     - Read latency, RD on the command slot to the first read data.
   * - 7
     - 29:24
     - WL
     - 6
     - Write latency, WR on the command slot to the first write data.

Reset words: 0x150B_0909, 0x020A_031E, 0x0A06_0304, 0x4402_0411, 0x052C_0487, 0x0404_0704,
0x0008_008B and 0x060C_0750.

Address map
-----------

The address map registers are static. Positions count piece address bits, in which byte address
bit 6 is position 0. The column occupies six consecutive positions from COL_POS and the row
eighteen from ROW_POS. Each channel, bank-group and bank bit is taken from its own position.
Channel bits at and above log2(``NUM_CHANNELS``) are not used. When XOR_EN bit b is set, bit b of
the bank index {bank group, bank} is inverted where the piece address bit at XOR_POS[b] is 1.
The reset map places the bank bits just above the column, the channel bits above the bank bits
and the row above them.

.. list-table:: MAP registers (0x0200)
   :header-rows: 1
   :widths: 18 10 20 16 36

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - MAP_CHAN
     - 5:0
     - CHAN_POS0
     - 10
     - Position of channel bit 0.
   * - MAP_CHAN
     - 13:8
     - CHAN_POS1
     - 11
     - Position of channel bit 1.
   * - MAP_BANK
     - 5:0
     - BG_POS0
     - 6
     - Position of bank-group bit 0.
   * - MAP_BANK
     - 13:8
     - BG_POS1
     - 7
     - Position of bank-group bit 1.
   * - MAP_BANK
     - 21:16
     - BA_POS0
     - 8
     - Position of bank bit 0.
   * - MAP_BANK
     - 29:24
     - BA_POS1
     - 9
     - Position of bank bit 1.
   * - MAP_ROWCOL
     - 5:0
     - COL_POS
     - 0
     - Position of column bit 0.
   * - MAP_ROWCOL
     - 13:8
     - ROW_POS
     - 12 / 10
     - Position of row bit 0.
   * - MAP_XOR
     - 5:0
     - XOR_POS0
     - ROW_POS
     - Hash source of bank index bit 0.
   * - MAP_XOR
     - 13:8
     - XOR_POS1
     - ROW_POS + 1
     - Hash source of bank index bit 1.
   * - MAP_XOR
     - 21:16
     - XOR_POS2
     - ROW_POS + 2
     - Hash source of bank index bit 2.
   * - MAP_XOR
     - 29:24
     - XOR_POS3
     - ROW_POS + 3
     - Hash source of bank index bit 3.
   * - MAP_XOR_EN
     - 3:0
     - XOR_EN
     - 0
     - Hash enable per bank index bit.
   * - MAP_SIZE
     - 20:0
     - MEM_SIZE_MB
     - 8192 / 2048
     - Memory size in MiB. A piece at or above it gets DECERR.

Ports
-----

The PORT registers are static. There is one for each port.

.. list-table:: PORT[n] (0x0240 + 0x4 * n)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Bits
     - Field
     - Reset
     - Description
   * - 6:0
     - RB_QUOTA
     - 0
     - Return-buffer lines the port may hold in each channel. 0 is unlimited.
   * - 15:8
     - AGE_LIMIT
     - 64
     - Cycles a stream head of the port may wait before it ranks above every QoS level. 0
       disables aging.
   * - 16
     - INTERLEAVE_DIS
     - 0
     - Return whole read bursts in AR order, with no interleaving of IDs.

Scheduler
---------

.. list-table:: Scheduler registers (0x0280)
   :header-rows: 1
   :widths: 18 10 20 14 38

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - SCHED_WM
     - 6:0
     - WR_HIGH_WM
     - 36 / 18
     - Write queue entries at which read mode switches to write mode.
   * - SCHED_WM
     - 14:8
     - WR_LOW_WM
     - 12 / 6
     - Write queue entries at which write mode ends.
   * - SCHED_WM
     - 21:16
     - MIN_BATCH
     - 8
     - Writes issued before write mode may end at the low watermark.
   * - SCHED_AGE
     - 11:0
     - AGE_CAP
     - 512
     - Age in cycles at which a queue entry becomes urgent.
   * - SCHED_PAGE
     - 1:0
     - PAGE_POLICY
     - 2
     - 0 open, 1 closed, 2 adaptive. The value 3 is reserved.
   * - SCHED_PAGE
     - 4
     - FAST_ACT_EN
     - 1
     - Allow the ACT of an arbitration winner from the arbitration cycle.
   * - SCHED_PAGE
     - 15:8
     - PAGE_TIMEOUT
     - 16
     - Initial idle time in cycles before an open row is closed.
   * - SCHED_PAGE
     - 23:16
     - PAGE_TIMEOUT_MIN
     - 4
     - Lower bound of the adaptive timeout.
   * - SCHED_PAGE
     - 31:24
     - PAGE_TIMEOUT_MAX
     - 64
     - Upper bound of the adaptive timeout.

Refresh
-------

Refresh is disabled after reset. Debt limits count per-bank refresh credits.

.. list-table:: Refresh registers (0x02C0)
   :header-rows: 1
   :widths: 18 10 22 12 38

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - REF_CTRL
     - 0
     - ENABLE
     - 0
     - Issue refreshes.
   * - REF_CTRL
     - 1
     - PER_BANK
     - 1
     - Refresh per bank. When clear, only all-bank refresh is used.
   * - REF_CTRL
     - 2
     - TEMP_ENABLE
     - 0
     - Periodic temperature read and derating.
   * - REF_CTRL
     - 3
     - CAL_ENABLE
     - 0
     - Periodic calibration.
   * - REF_CTRL
     - 13:8
     - POSTPONE_LIMIT
     - 32
     - Largest debt. At this debt the target bank is refreshed at once.
   * - REF_CTRL
     - 19:16
     - PULLIN_LIMIT
     - 8
     - Largest number of refreshes pulled in ahead of their credit.
   * - REF_CTRL
     - 29:24
     - PAYDOWN_THRESHOLD
     - 4
     - Debt to which a switch pays refreshes down during its drain.
   * - REF_FALLBACK
     - 15:0
     - FALLBACK_CYCLES
     - 4096
     - Cycles at the postpone limit before the all-bank fallback. 0 disables the fallback.
   * - REF_TEMP
     - 23:0
     - TEMP_INTERVAL
     - 480000
     - Cycles between temperature reads.
   * - REF_TEMP_MR
     - 7:0
     - TEMP_MR_ADDR
     - 4
     - Mode register read for the temperature.
   * - REF_TEMP_MR
     - 15:8
     - TEMP_MASK
     - 0x07
     - Mask applied to the value read.
   * - REF_TEMP_MR
     - 18:16
     - TEMP_SHIFT
     - 0
     - Right shift applied after the mask, giving the derating table index.
   * - REF_DERATE
     - 3i+2:3i
     - DERATE[i]
     - 0
     - Right shift of T_REFI for table index i, i from 0 to 7.
   * - REF_CAL
     - 23:0
     - CAL_INTERVAL
     - 480000
     - Cycles between calibration commands.
   * - REF_CAL
     - 29:24
     - CAL_SEQ_ENTRY
     - 0
     - Sequence table index of the calibration instruction.

Power and PHY
-------------

Power-down and self-refresh are disabled after reset.

.. list-table:: Power and PHY registers (0x0300)
   :header-rows: 1
   :widths: 18 10 20 12 40

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - POWER_CTRL
     - 0
     - PD_ENABLE
     - 0
     - Enter power-down on the idle timer.
   * - POWER_CTRL
     - 1
     - SR_ENABLE
     - 0
     - Enter self-refresh on the idle timer.
   * - POWER_PD_IDLE
     - 15:0
     - PD_IDLE
     - 64
     - Idle cycles before power-down entry.
   * - POWER_SR_IDLE
     - 19:0
     - SR_IDLE
     - 16384
     - Idle cycles before self-refresh entry.
   * - PHY_UPD
     - 11:0
     - UPD_WINDOW
     - 512
     - Cycles within which a PHY update or retraining request is granted.
   * - PHY_LOCK
     - 15:0
     - LOCK_TIMEOUT
     - 4096
     - Cycles allowed for the PHY frequency lock.

Sequence table
--------------

The sequence table holds 64 instructions shared by every channel, and SEQ_ENTRY0 and SEQ_ENTRY1
give the first instruction of each sequence. The table and the entry points can be written at
any time. They must not be changed while a sequence that uses them runs. Every instruction
resets to OP_END, and every entry point to 0.

.. list-table:: SEQ_ENTRY0 (0x0340) and SEQ_ENTRY1 (0x0344)
   :header-rows: 1
   :widths: 18 10 20 52

   * - Register
     - Bits
     - Field
     - Description
   * - SEQ_ENTRY0
     - 5:0
     - INIT
     - Initialization.
   * - SEQ_ENTRY0
     - 13:8
     - SWITCH
     - Operating-point switch.
   * - SEQ_ENTRY0
     - 21:16
     - PDE
     - Power-down entry.
   * - SEQ_ENTRY0
     - 29:24
     - PDX
     - Power-down exit.
   * - SEQ_ENTRY1
     - 5:0
     - SRE
     - Self-refresh entry.
   * - SEQ_ENTRY1
     - 13:8
     - SRX
     - Self-refresh exit.

.. list-table:: SEQ_TABLE[i] (0x0400 + 0x4 * i)
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Description
   * - 7:0
     - WAIT
     - Cycles to wait after the instruction, or the parameter of a wait instruction.
   * - 15:8
     - MR_DATA
     - Mode-register value or MPC opcode.
   * - 23:16
     - MR_ADDR
     - Mode-register address.
   * - 27:24
     - CMD
     - Command of OP_CMD, coded as the PHY command type (1 ACT, 2 RD, 3 WR, 4 PRE, 5 PREA,
       6 REFPB, 7 REFAB, 8 MRW, 9 MRR, 10 MPC, 11 PDE, 12 PDX, 13 SRE, 14 SRX).
   * - 31:28
     - OP
     - 0 CMD, 1 WAIT, 2 WAIT_T, 3 BLOCK, 4 RELEASE, 5 DRAIN, 6 HOLD, 7 PREA, 8 REFAB, 9 FREQ,
       10 PHYINIT, 11 LOAD, 12 POWER, 13 JOIN, 15 END. The value 14 is reserved.

Counters
--------

Every channel keeps live counters and a set of counter registers. The registers show the values
captured by the most recent SNAPSHOT, never the live counts, so software reads a consistent set
for every channel. A SNAPSHOT captures every command issued up to and including the cycle of its
pulse, and the new values can be read from the second cycle after the pulse. COUNTER_CLEAR
zeroes the live counters and peaks and discards the events of the cycle of its pulse. When both
are written together the snapshot takes the counts before the clear. Clearing does not change
the counter registers, and it does not reset the row and turnaround tracking described below.
Every counter saturates at all ones.

A CAS is a row miss when it is the first CAS to its bank since an ACT to that bank, and a row
hit otherwise, so ROW_HITS + ROW_MISSES equals RD_CAS + WR_CAS. A CAS is a turnaround when it
is of the other type (read or write) than the previous CAS of the channel. Of two commands in
one cycle, slot 0 is taken first.

.. list-table:: CNT[c] registers (0x1000 + 0x100 * c)
   :header-rows: 1
   :widths: 10 20 10 60

   * - Offset
     - Name
     - Bits
     - Description
   * - 0x00
     - CYCLES
     - 31:0
     - Controller cycles.
   * - 0x04
     - BUSY
     - 31:0
     - Data-bus busy cycles: 2, 4 or 8 for every RD and WR at ratio 16, 8 or 4.
   * - 0x08
     - ROW_HITS
     - 31:0
     - CAS commands that are row hits.
   * - 0x0C
     - ROW_MISSES
     - 31:0
     - CAS commands that are row misses.
   * - 0x10
     - TURNAROUNDS
     - 31:0
     - Read-write turnarounds.
   * - 0x14
     - RD_CAS
     - 31:0
     - RD commands.
   * - 0x18
     - WR_CAS
     - 31:0
     - WR commands.
   * - 0x1C
     - ACTS
     - 31:0
     - ACT commands.
   * - 0x20
     - REFRESHES
     - 31:0
     - REFPB and REFAB commands.
   * - 0x24
     - UPDATES
     - 31:0
     - PHY update and retraining grants (rising edges of the acknowledge).
   * - 0x28
     - RDQ_OCC_ACC
     - 31:0
     - Read queue entries summed over every cycle.
   * - 0x2C
     - WRQ_OCC_ACC
     - 31:0
     - Write queue entries summed over every cycle.
   * - 0x30
     - RDQ_OCC_PEAK
     - 7:0
     - Largest read queue occupancy.
   * - 0x30
     - WRQ_OCC_PEAK
     - 15:8
     - Largest write queue occupancy.
   * - 0x34
     - REFRESH_DEBT
     - 7:0
     - Refresh debt at the snapshot, in per-bank refresh credits. Pulled-in refreshes read as 0.
   * - 0x34
     - REFRESH_DEBT_PEAK
     - 15:8
     - Largest refresh debt.

Utilization over an interval is the difference of BUSY between two snapshots divided by the
difference of CYCLES. The average queue occupancy is the difference of the accumulated value
divided by the difference of CYCLES.
