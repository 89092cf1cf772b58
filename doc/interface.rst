Interface specification
=======================

Yarker-DMC is a memory controller for x16 LPDDR5X-class devices. It accepts AXI4 traffic on up to six ports, splits every burst into 64-byte pieces, queues and reorders the pieces per channel and drives one command-level PHY interface per channel. This document specifies what is seen at the ports and registers. It is the reference for the testbench: where the RTL and this document disagree, this document decides which is fixed.

Builds
------

Both builds are the module ``ydm_top`` with different parameters. Each has its own file list in ``rtl/``.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build (``rtl/ydm_large.f``)
     - Small build (``rtl/ydm_small.f``)
   * - ``NUM_CHANNELS``
     - 4
     - 1
   * - ``NUM_PORTS``
     - 6
     - 2
   * - ``RDQ_DEPTH`` (read queue entries per channel)
     - 64
     - 32
   * - ``WRQ_DEPTH`` (write queue entries per channel)
     - 48
     - 24

Every other size is fixed: 64 return buffer lines per channel, 64 read pieces in flight per port, four write staging lines per port, 16 banks in four bank groups, 18 row bits and 6 column bits (in 64-byte units) per channel.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Controller clock, 480 MHz target. Every other port is synchronous to it.
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset. Asserted asynchronously, released inside the controller through a two-flop synchronizer.

There is one clock domain, so a reset of one clock domain is the full reset. While ``rst_ni`` is low and for two rising clock edges after it rises, the controller is in reset. In reset every output of the controller is low: no AXI ready or valid, no APB ``pready_o``, no PHY command slot valid, no PHY request or acknowledge. Note that ``pready_o`` low means that an APB access started in reset waits until reset ends.

When reset ends, the controller is in the configuration state (see below). The APB port accepts accesses from the first cycle after reset ends. The AXI ports hold ``AWREADY``, ``WREADY`` and ``ARREADY`` low until initialization completes. Everything that was in flight when reset was asserted is discarded: accepted bursts that were not answered are never answered, and the contents of the device are not defined by the controller (the device is initialized again).

Configuration state
-------------------

After reset the controller is in the configuration state. In it the AXI ports do not accept addresses or write data, and every queue and buffer is empty. Software programs the registers, including the static settings (address map, memory size and port settings), loads the sequence table and requests initialization (``CTRL.INIT``). The controller runs the initialization sequence on every channel and leaves the configuration state when every channel has completed it. The AXI ports accept transfers from the next cycle.

Software returns the controller to the configuration state with ``CTRL.DRAIN``. The AXI ports then stop accepting new addresses, every accepted burst is completed, and the controller enters the configuration state once every port and channel is idle. The static settings can be written only in the configuration state. A write to a static setting outside it returns ``PSLVERR`` and has no effect, so a piece is never mapped with settings that change while it is queued.

AXI4 slave ports
----------------

Each port ``p`` (0 to ``NUM_PORTS`` - 1) is an AXI4 slave with 256-bit data, 40-bit addresses and 8-bit IDs. The ports are packed arrays indexed by port, and each channel of the AXI protocol is a packed struct from ``ydm_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Fields
   * - ``s_axi_aw_i[p]``, ``s_axi_ar_i[p]``
     - in
     - ``axi_ax_t``
     - ``id`` (8), ``addr`` (40), ``len`` (8), ``size`` (3), ``burst`` (2), ``lock``, ``cache`` (4), ``prot`` (3), ``qos`` (4)
   * - ``s_axi_awvalid_i``, ``s_axi_arvalid_i``
     - in
     - 1 per port
     -
   * - ``s_axi_awready_o``, ``s_axi_arready_o``
     - out
     - 1 per port
     -
   * - ``s_axi_w_i[p]``
     - in
     - ``axi_w_t``
     - ``data`` (256), ``strb`` (32), ``last``
   * - ``s_axi_wvalid_i``, ``s_axi_wready_o``
     - in, out
     - 1 per port
     -
   * - ``s_axi_b_o[p]``
     - out
     - ``axi_b_t``
     - ``id`` (8), ``resp`` (2)
   * - ``s_axi_bvalid_o``, ``s_axi_bready_i``
     - out, in
     - 1 per port
     -
   * - ``s_axi_r_o[p]``
     - out
     - ``axi_r_t``
     - ``id`` (8), ``data`` (256), ``resp`` (2), ``last``
   * - ``s_axi_rvalid_o``, ``s_axi_rready_i``
     - out, in
     - 1 per port
     -

``cache`` and ``prot`` are accepted and ignored. ``qos`` sets the priority of the burst's pieces at the channel arbiters (higher first). Write data must follow the protocol order: the W beats of bursts are accepted in AW order. A master may present W beats before their AW.

Supported bursts
~~~~~~~~~~~~~~~~

Every burst type and size of AXI4 is accepted: INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats, FIXED bursts of 1 to 16 beats, ``size`` from 0 (one byte) to 5 (32 bytes), and unaligned start addresses. Narrow beats use the byte lanes that AXI assigns to their address. The controller splits every burst into 64-byte pieces. A read piece carries the set of bytes that the burst's beats return from it, and a write piece carries the strobes of its beats.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Read response
     - Write response
   * - Normal access
     - ``OKAY`` on every beat
     - ``OKAY``
   * - Exclusive access (``lock`` = 1)
     - ``OKAY``, performed as a normal access
     - ``OKAY``, performed as a normal access
   * - A piece whose address is at or above the programmed memory size (``MAP_SIZE``)
     - ``DECERR`` and zero data on the beats of that piece, other beats of the burst as normal
     - ``DECERR`` for the burst. The bytes of the out-of-range piece are not written, other pieces are written
   * - ``burst`` = 3 (reserved), WRAP with a length other than 2, 4, 8 or 16, or ``size`` above 5
     - ``len`` + 1 beats of zero data with ``SLVERR``, no memory access
     - ``SLVERR``, the W beats are accepted and dropped, no memory access

Ordering
~~~~~~~~

The following rules hold between transfers of the same port.

* R beats of one ID are returned in AR order. R data of different IDs can be returned in any order, and bursts of different IDs can interleave at 64-byte piece boundaries. When ``PORT_CFG.INTERLEAVE_DIS`` is set for the port, whole bursts are returned in AR order.
* B responses of a port are returned in AW order, whatever the IDs.
* ``RLAST`` is set on the last beat of every burst, and the number of beats of a burst is always ``len`` + 1.

Outcomes on one address
~~~~~~~~~~~~~~~~~~~~~~~

Each channel serializes the pieces that reach it. A piece reaches its channel (it *arrives*) once it has won the channel arbiter. Every channel behaves as a sequential byte memory in arrival order: a read piece returns, for every byte it needs, the value written by the last write piece that arrived before it and wrote that byte, or the initial content of the device if there was none. Forwarding from the write queue, merging of full overwrites, holding of reads and the reordering of device commands are not visible at the ports.

Arrival order is constrained as follows, and is otherwise free.

* The pieces of one port's read stream arrive in AR order and in address order within a burst (wrapping bursts in their wrap order). The same holds for each port's write stream in AW order.
* The B response of a write burst is sent after all of its pieces have arrived. A read whose AR handshake happens after the B handshake of a write therefore sees that write, whichever ports the two use.
* A read and a write that are both in flight (the read's AR handshake precedes the write's B handshake, and the write's AW handshake precedes the read's last R beat) can arrive in either order. The outcome is decided per 64-byte piece: each read piece sees either none or all of the bytes that one write piece writes, and the pieces of one burst decide independently, because they can go to different channels. A read piece that sees a write piece also sees every earlier write piece of the same port to the same 64-byte block.
* Two writes from different ports to the same bytes that are both in flight land in either order. The later arrival wins for every byte it writes.
* Two writes from one port to the same bytes land in AW order.
* A write that has not arrived is never seen, and a read never sees a write whose AW handshake happened after the read's last R beat.

Throughput and latency
~~~~~~~~~~~~~~~~~~~~~~

Each port accepts one AR and one AW per cycle when its queues have room, and one W beat per cycle while one of its four staging lines is free. It returns one R beat per cycle when the data is present. Each channel accepts one piece per cycle from the ports.

APB4 register port
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``psel_i``
     - in
     - 1
     - Select
   * - ``penable_i``
     - in
     - 1
     - Access phase
   * - ``pwrite_i``
     - in
     - 1
     - Write
   * - ``paddr_i``
     - in
     - 16
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - Write data
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes
   * - ``pprot_i``
     - in
     - 3
     - Ignored
   * - ``prdata_o``
     - out
     - 32
     - Read data
   * - ``pready_o``
     - out
     - 1
     - High in the access phase. Every access completes in its first access cycle.
   * - ``pslverr_o``
     - out
     - 1
     - Error: unmapped address, write to a read-only register, or write to a static register outside the configuration state. The access has no effect.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, high while any enabled bit of ``IRQ_STATUS`` is set

PHY interface
-------------

Each channel ``c`` has its own PHY interface. The PHY owns CK and WCK and the encoding of commands on the CA bus. The controller issues decoded commands.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width per channel
     - Description
   * - ``phy_cmd_o[c][0]``, ``phy_cmd_o[c][1]``
     - out
     - ``phy_cmd_t``
     - Command slots 0 and 1. Fields: ``valid``, ``cmd`` (``cmd_e``), ``bg`` (2), ``ba`` (2), ``row`` (18), ``col`` (6), ``mr_addr`` (8), ``mr_data`` (8)
   * - ``phy_wrdata_valid_o[c]``
     - out
     - 1
     - Write data valid
   * - ``phy_wrdata_o[c]``
     - out
     - 256
     - Write data
   * - ``phy_wrmask_o[c]``
     - out
     - 32
     - Write data mask, one bit per byte, 1 = byte not written
   * - ``phy_rddata_valid_i[c]``
     - in
     - 1
     - Read data valid
   * - ``phy_rddata_i[c]``
     - in
     - 256
     - Read data
   * - ``phy_freq_req_o[c]``
     - out
     - 1
     - Frequency change request
   * - ``phy_freq_point_o[c]``
     - out
     - 2
     - Target operating point, valid with the request
   * - ``phy_freq_ratio_o[c]``
     - out
     - ``ratio_e``
     - Target beats-per-cycle ratio, valid with the request
   * - ``phy_freq_ack_i[c]``
     - in
     - 1
     - The PHY has locked at the target point
   * - ``phy_upd_req_i[c]``, ``phy_retrain_req_i[c]``
     - in
     - 1
     - PHY update and retraining requests
   * - ``phy_upd_ack_o[c]``, ``phy_retrain_ack_o[c]``
     - out
     - 1
     - Grants
   * - ``phy_init_start_o[c]``
     - out
     - 1
     - Start PHY initialization
   * - ``phy_init_done_i[c]``
     - in
     - 1
     - PHY initialization complete

Commands
~~~~~~~~

A slot carries one command when its ``valid`` bit is set. Slot 0 is issued before slot 1 within a cycle. The fields that a command does not use are don't-care.

.. list-table::
   :header-rows: 1

   * - ``cmd``
     - Code
     - Fields used
     - Meaning
   * - ``CMD_ACT``
     - 1
     - ``bg``, ``ba``, ``row``
     - Activate a row
   * - ``CMD_RD``
     - 2
     - ``bg``, ``ba``, ``col``
     - Read one 64-byte piece (BL32 on x16)
   * - ``CMD_WR``
     - 3
     - ``bg``, ``ba``, ``col``
     - Write one 64-byte piece with its mask
   * - ``CMD_PRE``
     - 4
     - ``bg``, ``ba``
     - Precharge one bank
   * - ``CMD_PREA``
     - 5
     -
     - Precharge all banks
   * - ``CMD_REFPB``
     - 6
     - ``bg``, ``ba``
     - Per-bank refresh
   * - ``CMD_REFAB``
     - 7
     -
     - All-bank refresh
   * - ``CMD_MRW``
     - 8
     - ``mr_addr``, ``mr_data``
     - Mode-register write
   * - ``CMD_MRR``
     - 9
     - ``mr_addr``
     - Mode-register read
   * - ``CMD_MPC``
     - 10
     - ``mr_data`` (opcode)
     - Multi-purpose command, for example calibration
   * - ``CMD_PDE``, ``CMD_PDX``
     - 11, 12
     -
     - Power-down entry and exit
   * - ``CMD_SRE``, ``CMD_SRX``
     - 13, 14
     -
     - Self-refresh entry and exit

Mode-register addresses, values and MPC opcodes come only from the sequence table and the refresh settings. The controller does not interpret them.

Ratio and data timing
~~~~~~~~~~~~~~~~~~~~~

The active timing set selects the ratio of device data beats to controller cycles. A piece occupies the data bus for a number of consecutive cycles set by the ratio, and each cycle carries a fixed group of its bytes on the low lanes.

.. list-table::
   :header-rows: 1

   * - Ratio (``ratio_e``)
     - Beats per cycle
     - Cycles per piece
     - Bits per cycle
     - Bytes in cycle k of a piece
   * - ``RATIO_16`` (0)
     - 16
     - 2
     - 256
     - 32k to 32k + 31
   * - ``RATIO_8`` (1)
     - 8
     - 4
     - 128 (lanes 127:0)
     - 16k to 16k + 15
   * - ``RATIO_4`` (2)
     - 4
     - 8
     - 64 (lanes 63:0)
     - 8k to 8k + 7

Write data of a WR issued in cycle ``t`` is driven in cycles ``t + WL`` to ``t + WL + n - 1``, where ``n`` is the number of cycles per piece and ``WL`` is the write latency of the active timing set. ``phy_wrdata_valid_o`` is high in exactly those cycles. Unused upper lanes carry mask bits of 1.

Read data of a RD issued in cycle ``t`` is expected in cycles ``t + RL`` to ``t + RL + n - 1`` with ``phy_rddata_valid_i`` high. The controller does not depend on the exact cycle: it takes read data in issue order, ``n`` valid cycles per piece, so the PHY may add a fixed delay. An MRR returns one piece-sized group in the same way, and the mode-register value is in bits 7:0 of its first cycle.

Timing rules
~~~~~~~~~~~~

Every timing value is in controller cycles of the active operating point. A rule "A to B at least ``tX``" means that when command A is issued in cycle ``a`` and command B in cycle ``b``, then ``b - a >= tX``. Commands in the two slots of one cycle are ``0`` cycles apart. The end of write data of a WR issued in cycle ``a`` is cycle ``a + WL + n``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Minimum
   * - ACT to RD or WR, same bank
     - ``tRCD``
   * - ACT to PRE, same bank
     - ``tRAS``
   * - ACT to ACT, same bank
     - ``tRC``
   * - ACT to ACT, different banks
     - ``tRRD``
   * - Five ACTs in a channel
     - the fifth at least ``tFAW`` after the first
   * - PRE to ACT, same bank
     - ``tRP``
   * - PREA to ACT
     - ``tRPab``
   * - PRE or PREA to PRE or PREA
     - ``tPPD``
   * - RD to PRE, same bank
     - ``tRTP``
   * - End of write data to PRE, same bank
     - ``tWR``
   * - RD or WR to RD or WR, same bank group
     - ``max(tCCD_L, n)``
   * - RD or WR to RD or WR, different bank groups
     - ``max(tCCD_S, n)``
   * - End of write data to RD, same bank group
     - ``tWTR_L``
   * - End of write data to RD, different bank groups
     - ``tWTR_S``
   * - RD to WR
     - ``tRTW``
   * - REFPB to ACT or REFPB, same bank
     - ``tRFCpb``
   * - REFPB to REFPB, any bank
     - ``tPBR2PBR``
   * - REFPB to ACT, other bank
     - ``tPBR2ACT``
   * - REFAB to any command
     - ``tRFCab``
   * - MRW to MRW
     - ``tMRW``
   * - MRW to any other command
     - ``tMRD``
   * - MRR to any command
     - ``tMRR``
   * - PDE to PDX
     - ``tCKE``
   * - PDX to any command
     - ``tXP``
   * - SRE to SRX
     - ``tSR``
   * - SRX to any command
     - ``tXSR``

Bank and device state
~~~~~~~~~~~~~~~~~~~~~

A RD or WR is issued only to a bank whose row is open, and addresses the open row. An ACT is issued only to a closed bank. REFPB is issued only to a closed bank, and REFAB, SRE and a frequency change only when every bank is closed. A PRE to a closed bank is allowed and has no effect. After PDE the only command is PDX, and after SRE the only command is SRX. No command is issued while a frequency change, a PHY update or a retraining is granted.

Refresh
~~~~~~~

Each bank must be refreshed at least once in every window of ``REFRESH_WINDOW`` tREFIpb intervals, where tREFIpb is tREFI / 16 of the active timing set, derated as programmed. A REFAB refreshes every bank. In self-refresh the device refreshes itself. Over any long interval the number of refreshes of every bank must keep up with the elapsed time: after ``k`` tREFIpb intervals outside self-refresh, each bank has had at least ``k / 16 - P`` refreshes, where ``P`` is the programmed postpone limit divided by 16. The window used by the testbench is 9 tREFI (144 tREFIpb), and the register settings must keep the postpone limit, the round of 16 banks and the longest PHY hold inside it.

Frequency change
~~~~~~~~~~~~~~~~

The controller raises ``phy_freq_req_o`` with ``phy_freq_point_o`` and ``phy_freq_ratio_o`` stable, only while every bank is closed and no data is in flight, and issues no command until the PHY acknowledges. The PHY raises ``phy_freq_ack_i`` once it has locked at the new point, and holds it until the request drops. The controller drops the request in the cycle after it sees the acknowledge and issues no command until the acknowledge has dropped. The timing set of the new point is in force from the first command after the handshake.

Update and retraining
~~~~~~~~~~~~~~~~~~~~~

The PHY raises ``phy_upd_req_i`` (or ``phy_retrain_req_i``) and holds it until its work is done. The controller raises the matching acknowledge once every issued command has completed and all data has been transferred. For retraining every bank is also closed. The acknowledge stays high until the request drops and falls in the next cycle. No command is issued while an acknowledge is high or in the cycle after it falls. The acknowledge is raised within ``PHY_CFG.UPD_WINDOW`` cycles of the request, except when the request arrives during a sequence (initialization, operating-point switch or power-state change) or in self-refresh. Then the window starts when the sequence or the self-refresh exit ends, and a pending request is a reason to leave self-refresh.

Initialization
~~~~~~~~~~~~~~

The initialization sequence raises ``phy_init_start_o`` and holds it until ``phy_init_done_i`` is high. It then drops the start, and the PHY drops done in response. No command is issued between the start and the done.

Operating points
----------------

The controller holds four timing sets, one per operating point, in the registers. The active set is copied from the programmed set of the target point only by the load step of a sequence, so a change to a programmed set takes effect at the next switch. An operating-point switch (``CTRL.SWITCH`` with a target point) runs the switch sequence on every channel: intake is blocked, the queues are drained or held, every bank is precharged, the programmed mode-register writes are issued, the PHY frequency handshake runs, the new timing set is loaded and intake resumes. No accepted transfer is lost, duplicated or reordered by a switch. A switch requested while a sequence runs is ignored and flagged in ``STATUS.SWITCH_IGNORED``.

Power-down and self-refresh
---------------------------

When enabled, a channel with no queued work enters power-down after ``POWER_CFG.PD_IDLE`` idle cycles and self-refresh after ``POWER_CFG.SR_IDLE`` idle cycles, through the sequences at their entry points. A request for the channel at a port, a refresh that falls due in power-down, a pending PHY update or retraining, or a switch wakes the channel through the exit sequence. Refresh debt owed at self-refresh entry is kept and repaid after exit.

Sequence table
--------------

Each channel runs the microcode in the 64-word sequence table from the entry point of the requested sequence. The instruction format is the packed struct ``seq_instr_t``.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 31:28
     - ``op``
     - Operation (``seq_op_e``)
   * - 27:24
     - ``cmd``
     - Command for ``OP_CMD`` (``cmd_e``)
   * - 23:16
     - ``mr_addr``
     - Mode-register address
   * - 15:8
     - ``mr_data``
     - Mode-register value, MPC opcode, or operand
   * - 7:0
     - ``wait_cycles``
     - Cycles to wait after the instruction

.. include:: sequencer_ops.inc

Register map
------------

.. include:: registers.rst
