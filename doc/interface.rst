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

There is one clock domain, so a reset of one clock domain is the full reset. While ``rst_ni`` is low and for two rising clock edges after it rises, the controller is in reset. In reset every control output of the controller is low: no AXI ready or valid, no APB ``pready_o``, no PHY command slot valid, no write data valid, no PHY request, start or acknowledge. Data and address fields that travel with a valid signal are not defined while it is low. Note that ``pready_o`` low means that an APB access started in reset waits until reset ends.

When reset ends, the controller is in the configuration state (see below). The APB port accepts accesses from the first cycle after reset ends. The AXI ports hold ``AWREADY``, ``WREADY`` and ``ARREADY`` low until initialization completes. Everything that was in flight when reset was asserted is discarded: accepted bursts that were not answered are never answered, and the contents of the device are not defined by the controller (the device is initialized again).

A reset ends every sequence, handshake and power state of the controller, whatever was running when it was asserted. A sequence is never resumed after reset, so a switch cut short by reset raises no ``SWITCH_DONE``. The controller then treats the device as uninitialized. It issues no PDX, SRX or other command until the PHY initialization handshake of the next initialization has completed, so a reset taken in power-down or self-refresh is left by that handshake alone. The PHY must return the device to its power-up state in that handshake, whether it was in power-down, in self-refresh or in the middle of a frequency change. The refresh engine issues no command from reset until initialization completes, so the only refreshes before then are those of the initialization sequence. A PHY that still holds ``phy_freq_ack_i`` or ``phy_init_done_i`` from before the reset drops it because the request or start is low, and the controller raises neither again until it has seen it low.

Every initialization runs at operating point 0, so after a reset the controller and the PHY interface run at point 0, also when the reset was taken in the middle of a switch or after a switch to another point. Until the load step of the initialization sequence the active timing set is all zero, which is harmless because no command is issued before the PHY handshake. The load step copies the programmed set of point 0, and its ratio, RL and WL are in force from the first command after the handshake. While ``phy_init_start_o`` is high, ``phy_freq_point_o`` carries 0 and ``phy_freq_ratio_o`` the ratio of the active set, and the PHY must initialize at that point and ratio, whatever point it was locked at before. An initialization sequence must therefore place ``OP_LOAD`` before ``OP_PHYINIT``.

Every register returns to its reset value, including the four timing sets, the sequence table (all ``OP_END``) and its entry points. After a reset software must program the timing sets, the static settings and the sequence table again, request ``CTRL.INIT``, and treat the contents of the device as lost. To return to the point that was in use before the reset, it requests a switch to that point once ``STATUS.CFG_STATE`` has fallen.

.. list-table:: First cycle in which each port accepts a transfer after reset
   :header-rows: 1
   :widths: 20 30 50

   * - Port
     - First accepting cycle
     - State seen
   * - APB
     - First cycle after reset ends
     - Every register reads its reset value. ``STATUS`` reads ``CFG_STATE`` 1, ``SWITCH_BUSY`` 0, ``SWITCH_IGNORED`` 0 and ``CUR_POINT`` 0, and every ``CHAN_STATUS`` reads ``INIT_DONE`` 0, ``SEQ_BUSY`` 0, ``POWER`` 0 (active) and ``POINT`` 0.
   * - AXI (AW, W, AR)
     - Cycle after ``STATUS.CFG_STATE`` falls at the end of initialization
     - Every channel is active at point 0 with the programmed set of point 0 in force. ``CHAN_STATUS`` reads ``INIT_DONE`` 1, ``POWER`` 0 and ``POINT`` 0. A transfer accepted in this cycle is served like any later one.
   * - PHY
     - Not a transfer port. In reset every control output is low, and ``phy_freq_point_o`` and ``phy_freq_ratio_o`` are 0 (``RATIO_16``)
     - The initialization sequence raises ``phy_init_start_o`` with point 0 and the ratio of the active set, and no command slot is valid before that handshake has completed.

Configuration state
-------------------

After reset the controller is in the configuration state. In it the AXI ports do not accept addresses or write data, and every queue and buffer is empty. Software programs the registers, including the static settings (address map, memory size and port settings), loads the sequence table and requests initialization (``CTRL.INIT``). The controller runs the initialization sequence on every channel, followed by the zero fill when inline ECC is on (Inline ECC), and leaves the configuration state when every channel has completed them. The AXI ports accept transfers from the next cycle.

Software returns the controller to the configuration state with ``CTRL.DRAIN``. The AXI ports then stop accepting new addresses (``AWREADY`` and ``ARREADY`` low), keep accepting the W beats of accepted bursts, complete every accepted burst, and the controller enters the configuration state once every port and channel is idle. The static settings can be written only in the configuration state. A write to a static setting outside it returns ``PSLVERR`` and has no effect, so a piece is never mapped with settings that change while it is queued.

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

Every burst type and size of AXI4 is accepted: INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16 beats, FIXED bursts of 1 to 16 beats, ``size`` from 0 (one byte) to 5 (32 bytes), and unaligned start addresses. Narrow beats use the byte lanes that AXI assigns to their address. The controller splits every burst into 64-byte pieces. A piece is a run of consecutive beats of the burst that fall in one 64-byte aligned block, and every beat of a FIXED burst is a piece of its own. A WRAP burst that starts inside a block and wraps back into it therefore has two pieces of that block (a 128-byte WRAP from offset 32 has bytes 32 to 63 of the first block, the second block, and bytes 0 to 31 of the first block), and a FIXED read of 16 beats to one address has 16 pieces. Pieces of other IDs, and writes of other ports to the block, can come between two pieces of one burst, so the beats of such a burst can return different values of one byte. A read piece carries the set of bytes that the burst's beats return from it, and a write piece carries the strobes of its beats.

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
   * - With inline ECC on, a piece whose mapped column is 56 to 63
     - As for a piece at or above ``MAP_SIZE``
     - As for a piece at or above ``MAP_SIZE``
   * - With inline ECC on, a read piece that needs an uncorrectable or poisoned word
     - ``SLVERR`` and zero data on the beats of that piece, other beats of the burst as normal
     -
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

Forwarding and merging do not hold a queued write back without bound. A queued write that has reached the age cap (``SCHED_AGE.AGE_CAP``), or on which a queued read waits because the write lacks some of the read's bytes, takes no new forward or merge from the next cycle on. Later reads to its address then wait for it, and later full writes to its address are queued behind it. Pieces that arrive later for its address therefore cannot keep it from issuing.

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

Idle read latency
~~~~~~~~~~~~~~~~~

An idle read is a one-piece read to a closed bank that is not being refreshed, in a channel whose queues are empty, where the bank's last PRE issued at least tRP - 3 cycles before the AR handshake (tRPab - 3 cycles for a PREA). Its ACT is issued 3 cycles after the AR handshake and its RD tRCD cycles later. At ratio 16 with a tRCD of 9 cycles, the first R beat leaves RL + 14 cycles after the handshake, where RL is the read latency of the active timing set.

Refresh that is not urgent does not add to this. A per-bank or all-bank refresh, precharge-all, MRR or MPC of the refresh engine that would be issued in the cycles after the AR handshake, up to the cycle of the read's ACT, is held back, so that the ACT keeps its place 3 cycles after the handshake. The hold lasts at most 6 cycles in a row, because a piece can wait at the arbiter, and it never applies to an urgent refresh, so it cannot delay refresh past the postpone limit. In the cycle of the handshake the channel is not yet known, so every idle channel holds its refresh in that cycle. A maintenance command issued in the cycle of the AR handshake was decided before the read could be seen, and it still counts. When its spacing to an ACT (tPBR2ACT, tMRR, tRPab or tRFCab) is longer than 3 cycles, the read takes the queue path, and its ACT follows 7 cycles after the handshake, or later if that spacing ends later.

Refresh that can no longer wait goes ahead of an idle read. This is an urgent refresh (Registers, Refresh), a per-bank refresh at a bank's own deadline, and the all-bank fallback. The read's ACT follows as soon as the timing set allows. With such a refresh, the first R beat leaves at most the following number of cycles later than without refresh:

.. list-table::
   :header-rows: 1

   * - Refresh mode
     - Additional cycles, at most
   * - Per bank
     - tPBR2PBR + tRFCpb
   * - All bank
     - tRPab + tRFCab
   * - All-bank fallback
     - tRFCpb + tRPab + tRFCab

Several banks at their own deadline are refreshed one per-bank refresh every tPBR2PBR, and each of these refreshes can add up to tPBR2PBR cycles. Debt above the limit, which can build up during a PHY hold, is repaid as Registers, Refresh states, and the read waits for that repayment.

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
     - High when an access completes, in its first access cycle. An access started in reset has one wait state (see "APB access").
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
     - Target operating point, valid with the request and with ``phy_init_start_o``
   * - ``phy_freq_ratio_o[c]``
     - out
     - ``ratio_e``
     - Target beats-per-cycle ratio, valid with the request and with ``phy_init_start_o``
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

Data is in flight from the cycle in which its command is issued to its last data cycle. For a WR issued in cycle ``t`` the last data cycle is ``t + WL + n - 1``. For a RD or MRR it is the cycle in which its ``n``-th valid cycle of read data arrives, which is ``t + RL + n - 1`` or later by the PHY's delay. Every rule that needs no data in flight (the load step, the frequency request, PDE and SRE, and the update and retraining acknowledge) therefore waits for read data that the PHY delays.

Timing rules
~~~~~~~~~~~~

Every timing value is in controller cycles of the active operating point. A PREA closes every open bank, so the rules that end at a PRE (tRAS, tRTP, tWR) apply to a PREA for every bank that it closes. An MRR uses the data bus like a RD and counts as a RD in every rule that names RD. A rule "A to B at least ``tX``" means that when command A is issued in cycle ``a`` and command B in cycle ``b``, then ``b - a >= tX``. Commands in the two slots of one cycle are ``0`` cycles apart. The end of write data of a WR issued in cycle ``a`` is cycle ``a + WL + n``.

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
   * - PRE to REFPB, same bank, and PRE to REFAB or SRE
     - ``tRP``
   * - PREA to REFPB, REFAB or SRE
     - ``tRPab``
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

A RD or WR is issued only to a bank whose row is open, and addresses the open row. An ACT is issued only to a closed bank. REFPB is issued only to a closed bank, and REFAB, SRE and a frequency change only when every bank is closed. A PRE to a closed bank is allowed and has no effect. PDE and SRE are issued only when no read or write data is in flight. The controller decides this two cycles ahead, so a PDE or SRE issued in cycle ``p`` comes at least one cycle after the last data cycle of every WR (``p >= t + WL + n``) and at least three cycles after the last data cycle of every RD and MRR as received. After PDE the only command is PDX, and after SRE the only command is SRX. No command is issued before the first initialization sequence has completed its PHY initialization handshake, and none while a frequency change, a PHY update or a retraining is granted.

Refresh
~~~~~~~

Each bank must be refreshed at least once in every window of ``REFRESH_WINDOW`` tREFIpb intervals, where tREFIpb is tREFI / 16 of the active timing set, derated as programmed. The window used by the testbench is 9 tREFI (144 tREFIpb). A REFAB refreshes every bank. In self-refresh the device refreshes itself. The derated rate applies from the first temperature MRR that returns the new temperature.

The register settings must fit the postpone limit, one round of 16 per-bank refreshes and the longest PHY hold (update, retraining or frequency lock) inside the window. What the postpone limit and the round leave of the window, ``REFRESH_WINDOW - 16 - REF_CTRL.POSTPONE_LIMIT`` tREFIpb, is the hold headroom. It is counted in the tREFIpb of the highest derating in use, because a hotter device fills it faster. The longest hold ``H`` must satisfy ``ceil((H + C) / tREFIpb) <= REFRESH_WINDOW - 16 - REF_CTRL.POSTPONE_LIMIT`` at that derating, where ``C`` is the close that starts the repayment (Registers, Refresh).

A refresh becomes urgent at a threshold below the postpone limit, early enough for its longest wait (Registers, Refresh), so outside a PHY hold the debt does not pass the limit. The controller takes an update or retraining request, and raises a frequency request, only while the debt is below the postpone limit. The debt can therefore pass the limit only through a PHY hold that began below it, or by one credit when a power-down entry and the exit that follows it last longer than one tREFIpb, and in either case only until it is next below the limit. During a hold it rises into the headroom by one credit for every tREFIpb, and the excess is repaid after the hold at the rate given in Registers, Refresh. No new hold begins before that repayment is complete, so the excesses of two holds never add up.

Over any long interval the number of refreshes of every bank must keep up with the elapsed time. After ``k`` whole tREFIpb intervals outside self-refresh, each bank has had at least ``floor((k - 1) / 16) - P`` refreshes. ``P`` is the postpone limit plus the hold headroom, divided by 16 and rounded up, which the testbench computes from ``REF_CTRL.POSTPONE_LIMIT`` and its window. With the testbench window ``P`` is 8 for every postpone limit, because the headroom shrinks as the limit grows. Debt kept through self-refresh counts against the same allowance after the exit. A test whose settings leave a negative headroom fails before it starts.

Frequency change
~~~~~~~~~~~~~~~~

The controller raises ``phy_freq_req_o`` with ``phy_freq_point_o`` and ``phy_freq_ratio_o`` stable, only while every bank is closed, no data is in flight, no refresh is in progress and the refresh debt is below the postpone limit, and issues no command until the PHY acknowledges. The request is registered, so it rises at the earliest two cycles after the last data cycle of every earlier command. The PHY raises ``phy_freq_ack_i`` once it has locked at the new point, and holds it until the request drops. The controller drops the request in the cycle after it sees the acknowledge and issues no command until the acknowledge has dropped. The timing set of the new point is in force from the first command after the handshake.

Update and retraining
~~~~~~~~~~~~~~~~~~~~~

The PHY raises ``phy_upd_req_i`` (or ``phy_retrain_req_i``) and holds it until its work is done. The controller raises the matching acknowledge once every issued command has completed, refreshes included, and all data has been transferred. For retraining every bank is also closed. The acknowledge stays high while the request is high, and is low from the first cycle in which the request is low. No command is issued while an acknowledge is high or in the cycle after it falls. The acknowledge is raised within ``PHY_CFG.UPD_WINDOW`` cycles after the cycle in which the request can be taken. That is the cycle of the request, unless the request arrives during a sequence (initialization, operating-point switch or power-state change), in power-down or self-refresh, while the refresh debt is at or above the postpone limit, or while the acknowledge of the other kind is high. It is then the first later cycle in which no sequence runs or waits to run, the channel is out of power-down and self-refresh, the debt is below the limit and no acknowledge is high. A pending request is a reason to leave power-down and self-refresh. A refresh in progress in the first cycle of the window, or issued in it, adds the rest of its tRFCab or tRFCpb, counted from that cycle, to the window. The debt falls below the limit within ``D_ref`` cycles (Registers, Refresh), or, after an earlier hold, within that hold's repayment time, so a request that follows a hold at once is acknowledged within ``UPD_WINDOW`` plus the repayment time of that hold.

Initialization
~~~~~~~~~~~~~~

The initialization sequence raises ``phy_init_start_o`` and holds it until ``phy_init_done_i`` is high. It then drops the start, and the PHY drops done in response. No command is issued between the start and the done. While the start is high, ``phy_freq_point_o`` and ``phy_freq_ratio_o`` are stable and give the point and ratio at which the PHY initializes. They are point 0 and the ratio of the active set, because every initialization runs at point 0, also one requested after a drain to the configuration state.

The handshake returns the device to its power-up state, so every bank is closed after it, also when a drain to the configuration state left rows open. From the first cycle of an initialization sequence to its end the page policy issues no PRE, just as no ACT is issued, so a row that the drain left open stays open until the handshake closes it.

Operating points
----------------

The controller holds four timing sets, one per operating point, in the registers. The active set is copied from the programmed set of the target point only by the load step of a sequence, so a change to a programmed set takes effect at the next switch. An operating-point switch (``CTRL.SWITCH`` with a target point) runs the switch sequence on every channel: intake is blocked, the queues are drained or held, every bank is precharged, the programmed mode-register writes are issued, the PHY frequency handshake runs, the new timing set is loaded and intake resumes. No accepted transfer is lost, duplicated or reordered by a switch. A switch requested while a sequence runs is ignored and flagged in ``STATUS.SWITCH_IGNORED``.

The coordinator takes a switch request only when initialization has completed and neither a switch nor a drain to the configuration state is running. A request in the configuration state (initialization included), during a switch or during a drain, or written together with ``CTRL.INIT``, is ignored. An ignored request starts no sequence on any channel and leaves ``STATUS.SWITCH_BUSY``, ``STATUS.CUR_POINT``, every ``CHAN_STATUS`` and the PHY ports as they would be without it, and a switch that is running completes at its own target point. It sets ``STATUS.SWITCH_IGNORED`` (and so ``irq_o`` when ``IRQ_ENABLE.SWITCH_IGNORED`` is set) in time for the next APB access to read it. ``CHAN_STATUS.SWITCH_IGNORED`` is not set by a request that the coordinator ignores. A switch requested while a channel runs a power-down or self-refresh sequence is not ignored. It waits for that sequence and the exit sequence and then runs. ``CTRL.DRAIN`` written together with a switch that is taken has no effect.

Each channel runs the switch sequence on its own until ``OP_JOIN``, and every channel leaves ``OP_JOIN`` in the same cycle, once the last one has reached it. A channel that waits at the join of a switch leaves the command bus to its refresh engine, as in ``OP_DRAIN`` and ``OP_HOLD``, so its debt does not grow while another channel drains. At the join the engine pulls in no refresh and issues no temperature read or calibration command. It issues only the refreshes that fall due: in per-bank mode a REFPB while the debt is above zero, in all-bank mode a REFAB once the debt reaches 16 or the urgent threshold, whichever is lower, each with the PRE or PREA that it needs. The queues are empty or held, so apart from these refreshes only the page policy may close an idle row of a drained channel. In ``OP_FREQ``, while the request has not been raised because the debt is at or above the postpone limit, the engine issues the urgent refreshes in the same way.

``OP_DRAIN`` ends in the cycle in which the queues are empty, and ``OP_HOLD`` after its own cycle and wait, whatever the refresh debt. While the drain issues its queued work, the refresh engine goes on by the rules of Registers, Refresh, so the refreshes that it can place between the CAS commands pay the debt down without lengthening the switch. No refresh is added after the last RD or WR to bring the debt lower. The debt at the frequency request is then below the postpone limit but may be close to it, and it rises during the PHY lock as in any PHY hold. The lock must fit in the hold headroom (Refresh, PHY interface), and the excess is repaid after the switch as after any hold.

A refresh issued at the join can still be in progress when the join releases. The last one ends at most ``tRFCpb + 1`` cycles (REFPB) or ``tRFCab + 1`` cycles (REFAB) after the cycle of the release. The commands after the release wait for it only as the timing rules require, so a PREA or MRW may follow a REFPB at once, and every command waits tRFCab after a REFAB. The frequency request waits until every refresh has completed. The switch sequence should therefore place ``OP_JOIN`` right after ``OP_DRAIN`` or ``OP_HOLD``, so that the precharge-all and the mode-register writes follow the join and overlap a refresh in progress.

The switch time runs from the request to the first command at the new point. Beyond the drain, which ends with the last RD or WR of the last channel to drain, and the PHY lock time, from the frequency request to its acknowledge, it is made of the cycles of the sequence's own instructions and waits after the drain, the wait of ``OP_LOAD`` for the data of the drain's last commands, the rest of a refresh in progress when ``OP_DRAIN`` or ``OP_HOLD`` ends or when the join releases, and any urgent refresh in ``OP_FREQ`` while the debt is at the postpone limit. A channel that waits at the join adds nothing else, so a long drain of another channel does not lengthen the switch.

Power-down and self-refresh
---------------------------

When enabled, a channel with no queued work enters power-down after ``POWER_CFG.PD_IDLE`` idle cycles and self-refresh after ``POWER_CFG.SR_IDLE`` idle cycles, through the sequences at their entry points. A request for the channel at a port, a refresh that falls due in power-down, a temperature read or calibration command that falls due in power-down, a pending PHY update or retraining, or a switch wakes the channel through the exit sequence. Power-down is not entered while the refresh debt is at or above the postpone limit, a refresh is in progress, or a temperature read or calibration command is due, so a channel woken for one of them issues it before it powers down again. Once the idle count has reached ``POWER_CFG.PD_IDLE``, the refresh engine starts no refresh that is not urgent and pulls in none, so that the refreshes in progress end and the channel can enter power-down. A channel woken for an urgent refresh therefore issues that refresh, waits for it to end and powers down again. Refresh debt owed at self-refresh entry is kept and repaid after exit. Power-down entry and exit, and the refreshes issued between them, do not restart the idle count, so an idle channel that wakes from power-down only to refresh still reaches self-refresh. A cycle in which a PHY update or retraining request is high, acknowledged or not, is not idle, so the idle count starts again when the acknowledge falls.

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

.. list-table::
   :header-rows: 1

   * - ``op``
     - Code
     - Action
   * - ``OP_CMD``
     - 0
     - Issue ``cmd`` with ``mr_addr`` and ``mr_data``, then wait ``wait_cycles``
   * - ``OP_WAIT``
     - 1
     - Wait ``wait_cycles``
   * - ``OP_WAIT_T``
     - 2
     - Wait for the timing value selected by ``mr_data[3:0]`` of the active set, plus ``wait_cycles``: 0 tMRW, 1 tMRR, 2 tMRD, 3 tRP, 4 tRPab, 5 tRFCpb, 6 tRFCab, 7 tXP, 8 tCKE, 9 tXSR, 10 tSR, 11 tRCD, 12 tPPD. Other values wait 0.
   * - ``OP_BLOCK``, ``OP_RELEASE``
     - 3, 4
     - Stop and restart the channel's intake of pieces
   * - ``OP_DRAIN``
     - 5
     - Issue queued work until the queues are empty. Refresh continues.
   * - ``OP_HOLD``
     - 6
     - Hold the queues, issuing no traffic command, from this step to ``OP_RELEASE`` or ``OP_END``. Refresh continues.
   * - ``OP_PREA``, ``OP_REFAB``
     - 7, 8
     - Precharge all banks, or refresh all banks
   * - ``OP_FREQ``
     - 9
     - Frequency handshake to the target point, with the ratio of the active set. The request waits until the refresh debt is below the postpone limit and no refresh is in progress
   * - ``OP_PHYINIT``
     - 10
     - PHY initialization handshake
   * - ``OP_LOAD``
     - 11
     - Wait until no data is in flight, then copy the programmed timing set of the target point into the active set
   * - ``OP_POWER``
     - 12
     - Set the power state from ``mr_data[1:0]``: 0 active, 1 power-down, 2 self-refresh
   * - ``OP_JOIN``
     - 13
     - Wait until every channel has reached its join. In a switch sequence the channel issues the refreshes that fall due while it waits (Operating points)
   * - ``OP_END``
     - 15
     - End of sequence

Each instruction takes one cycle plus its wait. ``OP_FREQ`` and ``OP_PHYINIT`` hold their request until the PHY responds. ``OP_LOAD`` copies the set in the first of its cycles that follows the last data cycle of every earlier command (Ratio and data timing), so the data of every RD issued before the load is taken at the ratio and RL that the RD was issued with. The new set, and ``CHAN_STATUS.POINT``, take effect in the next cycle. A switch sequence places ``OP_LOAD`` before ``OP_FREQ``, so the request carries the new ratio, and no command is issued between them. An initialization sequence places ``OP_LOAD`` before ``OP_PHYINIT`` for the same reason. The mode-register values in the table are the same for every point, so software rewrites the switch sequence before each switch when the values differ.

Inline ECC
----------

Inline ECC protects every 64-bit word of memory with eight check bits, which are kept in the same devices as the data, in the last eighth of every row. It is switched on by the static setting ``ECC_CTRL.ECC_EN``, which resets to 0 and can be written only in the configuration state. While ``ECC_EN`` is clear, the other ECC settings have no effect, the ECC counters and logs stay at zero, ``IRQ_STATUS.ECC_UNCORRECTABLE`` is never set, and every command, response and cycle at the ports is the same as in a controller without inline ECC. Everything else in this section applies while ``ECC_EN`` is set.

Code
~~~~

Each word is protected by a (72,64) Hsiao SECDED code. Word ``i`` of a piece (``i`` from 0 to 7) holds bytes ``8i`` to ``8i + 7``, and its data bit ``j`` is bit ``j mod 8`` of byte ``8i + floor(j / 8)``. Every data bit ``j`` has an 8-bit column ``h(j)``. Data bits 0 to 55 take the 56 values of weight 3 in increasing order, and data bits 56 to 63 take 0x1F rotated left within eight bits by ``j - 56``. Check bit ``r`` is the XOR of the data bits whose column has bit ``r`` set, so every check bit covers 26 data bits. The check bits of a word form its check byte, ``encode(d)``, with check bit ``r`` in bit ``r``. Check bit ``r`` has the column ``1 << r``.

.. list-table:: Columns ``h(j)`` of the data bits
   :header-rows: 1

   * - ``j``
     - ``+0``
     - ``+1``
     - ``+2``
     - ``+3``
     - ``+4``
     - ``+5``
     - ``+6``
     - ``+7``
   * - 0
     - 0x07
     - 0x0B
     - 0x0D
     - 0x0E
     - 0x13
     - 0x15
     - 0x16
     - 0x19
   * - 8
     - 0x1A
     - 0x1C
     - 0x23
     - 0x25
     - 0x26
     - 0x29
     - 0x2A
     - 0x2C
   * - 16
     - 0x31
     - 0x32
     - 0x34
     - 0x38
     - 0x43
     - 0x45
     - 0x46
     - 0x49
   * - 24
     - 0x4A
     - 0x4C
     - 0x51
     - 0x52
     - 0x54
     - 0x58
     - 0x61
     - 0x62
   * - 32
     - 0x64
     - 0x68
     - 0x70
     - 0x83
     - 0x85
     - 0x86
     - 0x89
     - 0x8A
   * - 40
     - 0x8C
     - 0x91
     - 0x92
     - 0x94
     - 0x98
     - 0xA1
     - 0xA2
     - 0xA4
   * - 48
     - 0xA8
     - 0xB0
     - 0xC1
     - 0xC2
     - 0xC4
     - 0xC8
     - 0xD0
     - 0xE0
   * - 56
     - 0x1F
     - 0x3E
     - 0x7C
     - 0xF8
     - 0xF1
     - 0xE3
     - 0xC7
     - 0x8F

A word is decoded from its stored data ``d`` and stored check byte ``k``. Its syndrome is ``k XOR encode(d)``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Syndrome
     - Class
     - Data delivered
   * - 0
     - clean
     - ``d``
   * - equal to ``h(j)`` for some ``j``
     - corrected
     - ``d`` with bit ``j`` inverted
   * - exactly one bit set
     - corrected
     - ``d`` (the check byte was wrong)
   * - any other value
     - uncorrectable
     - ``d``, used only by a fill

A poisoned word is stored with the check byte ``encode(d) XOR 0x7F``. Its syndrome 0x7F has seven bits set and is no column of the code, so it decodes as uncorrectable whatever its data, and it is counted and reported as uncorrectable. A poisoned word with one more flipped bit, data or check, has a syndrome of even weight and also decodes as uncorrectable.

Layout
~~~~~~

Column pieces 0 to 55 of every row hold data, column pieces 56 to 62 hold check bytes, and column piece 63 is never read or written. The data piece at column ``c`` keeps the check byte of its word ``i`` in column piece ``56 + (c >> 3)``, at byte ``8 * (c & 7) + i``. The eight data pieces of one bank group, bank and row with the same ``c >> 3`` share that check piece and form an ECC group. A channel therefore stores data in seven eighths of its devices.

Address map with ECC
~~~~~~~~~~~~~~~~~~~~

The column of a piece is taken from two places. Column bits 2:0 come from the three positions from ``MAP_ROWCOL.COL_POS`` and column bits 5:3 from the three positions from ``ECC_CTRL.COLHI_POS``. The other fields of the map are used as with ECC off. The row field reads the three positions from ``COLHI_POS`` as zeros, so that the row bits above those that the devices decode stay zero when ``COLHI_POS`` lies inside the row field, as in the maps below. With ``COLHI_POS`` equal to ``COL_POS + 3``, which holds for the reset values, the map gives the same columns as with ECC off.

A piece whose mapped column is 56 to 63 has no memory behind it and is answered like a piece at or above ``MAP_SIZE``. A read returns ``DECERR`` and zero data on the beats of that piece, and the other beats of the burst as normal. A write burst that contains such a piece gets ``DECERR``, the bytes of that piece are not written and the other pieces of the burst are written. The piece enters no queue, so a wrong map leaves holes in the address space and never writes over check bytes.

To use all of the data space without holes, software places ``COLHI_POS`` at the top three positions of the mapped range and sets ``MEM_SIZE_MB`` to seven eighths of the capacity of the devices. For devices of ``2^n`` pieces in total, ``COLHI_POS`` is ``n - 3``, and every bit of channel, bank group, bank, column bits 2:0 and the row bits that the devices decode takes a position below ``n - 3``. Every piece below ``MAP_SIZE`` then has column bits 5:3 of at most 6. Because the row field reads the ``COLHI_POS`` positions as zeros, the mapped range reaches rows 0 to ``2^r - 1`` of every bank for devices of ``r`` row bits, and ``ECC_INIT.INIT_ROWS`` of ``2^r`` fills all of them. The following maps do this for devices of 2,048 MiB per channel (15 row bits).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - Large build, 8,192 MiB
     - Small build, 2,048 MiB
   * - ``COL_POS``
     - 0
     - 0
   * - ``BG_POS0``, ``BG_POS1``, ``BA_POS0``, ``BA_POS1``
     - 3, 4, 5, 6
     - 3, 4, 5, 6
   * - ``CHAN_POS0``, ``CHAN_POS1``
     - 7, 8
     - not used
   * - ``ROW_POS``
     - 9
     - 7
   * - ``COLHI_POS``
     - 24
     - 22
   * - ``MEM_SIZE_MB``
     - 7168
     - 1792
   * - ``INIT_ROWS``
     - 32768
     - 32768

Writes
~~~~~~

A write piece at column ``c`` is written to the device by two WR commands to the same bank and row. Its data WR writes the piece at column ``c``, and a later check WR writes its check bytes into the check piece of its ECC group. The data WR writes every byte of each word of which the piece writes at least one byte, and no byte of the other words, so the write mask at the PHY is the same for the eight bytes of a word. The check WR writes check byte ``8 * (c & 7) + i`` for each such word ``i``, with the value ``encode`` of the word as written by the data WR, or the poison pattern (Partial words). Its other bytes carry mask bits of 1.

One check WR carries the check bytes of every write of its ECC group whose data WR has issued and whose check bytes have not yet been written, and its mask enables the check bytes of all of them. The one exception is a write that a piece in insertion pins for a forward, or holds a read on, in the cycle in which the check WR is chosen. That write is left to the next check WR of its group, which can follow with no data WR in between and carries it whatever pieces arrive in its cycle, so a write is left out of at most one check WR. From the cycle after it was left out, such a write takes no new forward, and a read or fill of its piece waits for its check WR instead. A check WR is issued after the data WRs of the writes that it carries. While another write of its group has a data WR ready in the current write mode, it waits for that data WR, unless one of the writes it carries is urgent.

The eight whole-piece writes of a group therefore get one check WR when all of them are queued before the first of their data WRs issues and none of them becomes urgent. A group gets more than one check WR when one of its writes reaches the queue or becomes ready only after the check WR of earlier ones has issued, which is common when a write stream is longer than the write queue, and also when one of its writes is urgent or a second write to one of its pieces waits for the first. Each check WR carries at least one write whose data WR issued after the previous check WR of its group, unless it carries only writes left out of that check WR as above. At the PHY the WRs of one group therefore start with a data WR and contain two check WRs in a row only after such a write was left out, never three, and once the write queue is empty the last WR of every written group is a check WR. A stream of writes to ``N`` groups and ``D`` pieces issues between ``N`` and ``D`` check WRs.

A second write to a piece issues its data WR only after the check WR that carries the first, so at the PHY the WRs to one piece alternate between a data WR and a check WR that carries it. A read of a piece that arrives after a write to it returns the write's bytes, whether the write's data WR and check WR have issued or not (Outcomes on one address). Until the check WR has issued, such a read is forwarded from the write or waits for it, so no RD of the piece is issued between the data WR and the check WR of a write to it.

The devices hold the old check bytes of a write until the check WR that carries it has issued. Once ``CHAN_STATUS.WRQ_EMPTY`` of a channel is read as set, every check WR of the writes that reached the channel has issued, and the check bytes at the devices can be compared with their data from ``WL + P`` cycles later, when the data of the last check WR has reached them.

Partial words
~~~~~~~~~~~~~

A write piece writes a word in part when it writes some but not all of the word's eight bytes. Such a piece needs the old bytes of those words, and it is granted at its channel's arbiter only while a line of the channel's fill reserve and an entry of each queue are free. The reserve is ``ECC_FILL.FILL_LINES`` lines of the channel's return buffer, which no port's reads can take, so the reads of a channel hold at most ``64 - FILL_LINES`` lines. A ``FILL_LINES`` of 0 acts as 1. A write piece that writes every word whole or not at all needs no reserve line.

A piece that writes a word in part is never merged into a queued write. A queued write that writes a word in part takes no merge, before or after its fill has completed, and neither does a queued write whose data WR has issued. A full write to the piece of such a queued write makes a new entry behind it and issues its own data WR and check WR.

A piece that writes a word in part makes two queue entries, a fill read of its piece and the write, in that arrival order. The fill follows the rules of a read (it is served by the device or forwarded from a queued write), so it sees exactly the writes that arrived before its write, and it returns nothing to a port. A fill served by the device issues a data RD of the piece, with a check RD before it where needed (Reads). Once the fill's data has been decoded, the bytes that the write leaves unwritten in its partly written words are taken from the fill, corrected where needed, and the write's data WR writes those words whole. The write's data WR is never issued before its fill has completed, and the reserve line is free again once the fill has been merged.

A read or fill whose latest matching write is still waiting for its own fill is not forwarded from that write. It waits until the write's check WR has issued and is then served by the device.

Merges are made in the order in which the fills' data reaches their reserve lines, and consecutive merges overlap. A merge ends within 4 cycles of the cycle in which its fill's data reaches its reserve line when no other merge is waiting, and each merge waiting ahead of it adds at most 2 cycles. Every waiting merge holds a reserve line, so at most ``F - 1`` merges wait ahead of one, where ``F`` is ``FILL_LINES`` and a ``FILL_LINES`` of 0 counts as 1. To keep this bound, a merge that has waited one cycle for the return buffer's read port takes that port for one cycle ahead of the ports' read-out, and the channel's arbiter grants nothing while a merge waits to read its write's data or its reserve line. That stop lasts at most 2 cycles for each merge.

A fill decodes the words that its write writes in part. When one of them is uncorrectable, poisoned included, that word is poisoned: the write's data WR writes the merged bytes as they are, and its check WR writes the poison pattern for that word. The error is counted and logged and the interrupt is raised as for a read (Errors). A fill forwarded from a queued write in which a word that the fill needs is poisoned poisons that word again, and is neither counted nor logged. A word stays poisoned until a write that writes all eight of its bytes gives it valid check bytes. Poisoned data is never written with valid check bytes.

A read piece that needs a byte of a poisoned word returns ``SLVERR`` on every beat of that piece (Reads), whether it is served by the device or forwarded from the poisoning write. The B response of the write is not affected, because it is sent when the write arrives. In arrival order, a word is poisoned by a write that writes it in part while the word is poisoned or the device holds it uncorrectable, and is cleared by a write that writes it whole.

Reads
~~~~~

Each channel has a cache of 16 lines, each of which holds the check piece of one ECC group. A read piece or fill whose group has no line first issues a check RD, a RD of the group's check piece in the row that its data RD needs, and then its data RD. A check RD serves every queued read and fill of its group, and also those that reach the channel while it is being issued. The cache is emptied by reset and at the start of every initialization, and a check WR updates the bytes that it writes in a cached check piece but never takes a line.

A check RD is issued only for a group that holds no line. It takes an empty line if there is one, and otherwise replaces a line of another group that no issued data RD still needs, other than the line of the oldest urgent read or fill. That is the urgent read queue entry that arrived first, as it was in the previous cycle, so its line is excluded from the cycle after it takes that place up to the cycle of its data RD. While every line that is not excluded is needed by an issued RD, a check RD waits. When a line is replaced, the reads and fills that still need it for their data RD issue a check RD again. A group therefore gets a second check RD only after its line has been replaced, and that happens only when a check RD finds all 16 lines holding other groups. After the cache has been emptied, reads and fills of at most 16 groups issue exactly one check RD per group. The choice among the lines that may be replaced is not specified.

At the ports the cache is seen only in the check RDs at the PHY and in the ECC counters. The data of every data RD is decoded against the check bytes that the device holds when the data RD is issued.

A data RD decodes the eight words of its piece and acts on the words that its request needs. A read needs each word that holds a byte of its piece's byte-need mask (the bytes that the burst's beats return from the piece), and a fill needs each word that its write writes in part. Other words are not reported.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Words needed by a read piece
     - Response on every beat of the piece
     - Data
   * - every one clean
     - ``OKAY``
     - as stored
   * - at least one corrected, none uncorrectable
     - ``OKAY``
     - corrected
   * - at least one uncorrectable or poisoned
     - ``SLVERR``
     - zero

The other beats of the burst are not affected. Corrected data is not written back to the device. Data forwarded from a queued write is not decoded: the read returns ``OKAY``, or ``SLVERR`` when a word that it needs is poisoned in that write. A piece answered with ``DECERR`` is not read.

Decoding adds one cycle between the read data at the PHY and the return buffer and the cut-through, so every R beat leaves one cycle later than with ECC off. An idle read (Idle read latency) sends its first R beat one cycle later than with ECC off when its group's check piece is in the cache (RL + 15 at ratio 16 with a tRCD of 9 cycles). Otherwise its check RD takes the place of its RD and the data RD follows ``max(tCCD_L, P)`` cycles later, where ``P`` is the number of cycles of a piece on the data bus, so the first R beat leaves ``RL + 15 + max(tCCD_L, P)`` cycles after the handshake in that case.

Errors
~~~~~~

Every needed word that decodes as corrected adds one to the channel's ``ECC_CORRECTED`` counter, and every needed word that decodes as uncorrectable adds one to ``ECC_UNCORRECTABLE``. Words that are not needed and data forwarded from a queued write are not counted.

Each channel has a first-error log. While ``ECC_LOG_INFO.VALID`` is clear, the first data RD (read or fill) whose needed words contain a corrected or uncorrectable word writes the log and sets ``VALID``. The log holds the channel-local address of the piece, the index of its first word in error (the lowest-numbered uncorrectable word if there is one, otherwise the lowest-numbered corrected word), that word's syndrome, whether that word was uncorrectable, and whether the RD was a fill. While ``VALID`` is set, a further error sets ``OVERFLOW`` and leaves the rest of the log unchanged. Software reads the log and writes 1 to ``VALID``, which clears ``VALID`` and ``OVERFLOW``. An error in the cycle of that write is logged and leaves ``VALID`` set.

An uncorrectable word on any channel sets ``IRQ_STATUS.ECC_UNCORRECTABLE``, so ``irq_o`` is raised while ``IRQ_ENABLE.ECC_UNCORRECTABLE`` is set. A word that is forwarded poisoned does not set it. The counters, the log and the interrupt bit are updated within 8 cycles of the last cycle of read data of the data RD at the PHY.

For tests of the handlers, ``ECC_INJECT`` corrupts the next check WR of one channel. Once ``ARM`` is set, the next check WR issued on channel ``CHANNEL`` inverts check bit ``BIT_A`` in every check byte that it writes, and also ``BIT_B`` when ``TWO_BITS`` is set, and ``ARM`` reads 0 from the next cycle. One inverted bit decodes as a corrected check bit and two as uncorrectable. A ``BIT_B`` equal to ``BIT_A`` with ``TWO_BITS`` set inverts no bit. The check WRs of the zero fill (Memory initialization) are never corrupted and leave ``ARM`` set, so an injection armed before or during initialization acts on the first check WR after it. A read or fill that arrives after a write may be forwarded from it, so it sees a corrupted check byte only if it is served by the device after the check WR. A test therefore reads a corrupted piece once the write queue of its channel is empty (``CHAN_STATUS.WRQ_EMPTY``).

Memory initialization
~~~~~~~~~~~~~~~~~~~~~

Check bytes hold no valid code after power-up, so every initialization with ECC on ends with a zero fill while the controller is still in the configuration state. After its initialization sequence has ended, each channel writes zero to every byte of the data pieces (columns 0 to 55) of rows 0 to ``ECC_INIT.INIT_ROWS - 1`` of every bank. The fill uses the ordinary write path, and the code of a zero word is zero, so its check WRs write zero into column pieces 56 to 62 of those rows. The fill issues ACT, PRE, data WR and check WR commands under the timing rules, in an order that is not specified, while refresh continues, and it writes nothing else. ``CHAN_STATUS.INIT_DONE`` of a channel rises when the last check WR of its fill has issued, and ``STATUS.CFG_STATE`` falls when every channel has done so. An ``INIT_ROWS`` of 0 fills nothing, and values above 262,144 fill every row. The reset value fills every row of 18-bit row addresses, so tests program a small range. A fill follows the values of ``ECC_EN`` and ``INIT_ROWS`` at the start of its initialization. From that start until the fill ends, ``INIT_DONE`` reads 0, also in an initialization after a drain to the configuration state, while ``SEQ_BUSY`` shows the sequencer alone. PHY update and retraining requests are acknowledged during the fill as outside a sequence, and the fill's commands are counted like any other.

Outside the filled range the devices hold what they held before, which is not a valid code in general. A read there is decoded like any other: it returns ``OKAY`` with the stored data, ``OKAY`` with corrected data, or ``SLVERR``, and its errors are counted and logged. A write that writes whole words gives them valid check bytes. A partial write there poisons every word that it writes in part and that decodes as uncorrectable, so later reads of those words return ``SLVERR``. Software that fills only part of the memory must write whole words before it reads or partly writes outside the filled range.

Commands at the PHY
~~~~~~~~~~~~~~~~~~~

Check RDs and check WRs are ordinary ``CMD_RD`` and ``CMD_WR`` commands to column pieces 56 to 62 of the open row, and the data of a check WR is presented with its mask as for any WR. Every timing rule, the counters ``BUSY``, ``ROW_HITS``, ``ROW_MISSES``, ``TURNAROUNDS``, ``RD_CAS`` and ``WR_CAS``, and every rule of Scheduler that names a RD, a WR or a CAS apply to them as to any RD and WR.

.. list-table::
   :header-rows: 1
   :widths: 16 20 34 30

   * - Command
     - Column piece
     - Issued for
     - Mask (WR)
   * - data RD
     - ``c``
     - a read piece or a fill
     -
   * - check RD
     - ``56 + (c >> 3)``
     - a read piece or a fill whose group is not in the cache, before its data RD
     -
   * - data WR
     - ``c``
     - a write piece
     - the words that the piece writes, whole
   * - check WR
     - ``56 + (c >> 3)``
     - the writes of one group whose data WRs have issued
     - one check byte per word written

The figures reported for ECC traffic are check RDs per data RD and check WRs per data WR, taken from ``ECC_CHECK_RDS`` and ``RD_CAS - ECC_CHECK_RDS``, and from ``ECC_CHECK_WRS`` and ``WR_CAS - ECC_CHECK_WRS``. A read stream that covers whole ECC groups issues one check RD per eight data RDs while no line of its groups is replaced (Reads), a write stream one check WR per eight data WRs when its groups meet the condition of Writes, and random traffic up to one check CAS per data CAS. No target is set for these figures.

Scheduling and bounds with ECC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A check RD counts as a RD of the read queue and a check WR as a WR of the write queue in every rule of Scheduler: in ``MIN_BATCH``, in the rule that a mode issues one CAS before the other queue's oldest urgent entry ends it, and as the CAS that uses a row after its ACT. A write whose check WR has not issued keeps its queue entry and counts as a queued write to its bank and row, for the watermarks, the fast path, the page policy and the choice of a PRE. A read entry or fill has issued when its data RD has issued, and a write when the check WR that carries it has issued. The mode of the oldest urgent entry is kept until then.

A write issues one CAS more than with ECC off, its share of a check WR. A write left out of a check WR (Writes) is carried by the next check WR of its group, and an urgent write's check WR does not wait for data WRs, so being left out once does not add to the bound below. A read or fill issues one check RD when its group has no line, and one more each time its line is replaced before its data RD has issued (Reads), which needs check RDs of 16 other groups in between. The line of the oldest urgent read or fill is not replaced (Reads), so from the cycle in which an entry becomes the oldest urgent entry it issues at most one check RD, which the bound below counts. The exclusion starts a cycle late, so its line can still be replaced once, and the entry then issues that one check RD. Such a check RD can wait one cycle for the line that was excluded for the entry ahead of it. With ECC on the forward progress bound applies to the entry's last CAS (the data RD of a read or fill, the check WR that carries a write), with ``B`` replaced by

``B_E = B + RL + 3 * P + tCCD_L + max(8, 2 * F)``

which adds the entry's own extra CAS and a wait of at most ``RL + 2 * P + 8`` cycles for a free cache line, or of at most ``RL + 2 * P + 2 * F`` cycles for its fill's data and merge, with ``F`` as in Partial words. The second wait counts the ``F - 1`` merges that can wait ahead of the fill's own. With the top point's test set and the reset values ``B_E`` is 432 cycles, and ``B_E`` does not depend on ``FILL_LINES`` while it is at most 4. ``B_E`` also replaces ``B`` in Rows and in the aging bound, where ``RL + 16`` in ``G`` becomes ``RL + 17`` for the decode cycle and ``L`` is 0 only when the quotas add up to at most ``64 - FILL_LINES``. A write piece that writes a word in part can in addition wait for a reserve line, and for a read queue entry, so the write bound adds ``4 * (NUM_PORTS * (D + RL + 2 * P + max(16, 2 * F + 2)) + D)``. The reserve lines are held by the fills of at most ``NUM_PORTS - 1`` write heads aged before it and by queued fills, each line is freed within ``D + RL + 2 * P + max(16, 2 * F + 2)`` cycles of its grant, and a read queue entry is freed within ``D``. The line is freed when its merge reads it, at most ``2 * F`` cycles after the fill's data reaches it. Both terms are the same as with ``16`` while ``FILL_LINES`` is at most 7.

Registers
---------

The register block is an APB4 slave with a 16-bit address and 32-bit data, clocked by ``clk_i``.
It holds the four programmed timing sets, the address map, the port, scheduler, refresh, power
and PHY settings, the sequence table and its entry points, the control and status registers and
a read-back window onto the per-channel counters.

APB access
~~~~~~~~~~

A transfer completes in the first cycle of its access phase, with no wait state. Read data and
the error response are formed in the setup phase, and a write takes effect at the end of the
cycle in which PREADY is asserted. PREADY is asserted only in the access phase and is low in
reset. Address bits [1:0] are ignored. PPROT is ignored.

PSTRB is honoured on writes. A byte lane whose strobe is low keeps its old value, and a pulse or
write-1-to-clear bit acts only when its byte lane is strobed.

PSLVERR is asserted, and the transfer has no effect, for:

* an address that is not in the register map (reads and writes);
* a write to a read-only register (BUILD, CHAN_STATUS, ECC_LOG_ADDR, the counter registers);
* a write to a static register (the MAP, PORT, ECC_CTRL, ECC_FILL and ECC_INIT registers) while
  the controller is not in the configuration state.

The configuration state is sampled in the cycle in which PREADY is asserted. Reserved bits read
as zero and ignore writes. Reads have no side effects.

A transfer whose setup phase falls in reset, or whose access phase is reached by a reset, waits
with PREADY low until reset ends. Its first access cycle after reset takes the place of the
setup phase and is one wait state, and PREADY is asserted in the next cycle. A read started in
reset therefore returns the value that a read started in the first cycle after reset would
return, and a write started in reset takes effect after reset.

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
~~~~~~~~~~~~~~~~

Offsets are byte addresses. Where a reset value depends on the build, the large build is given
first and the small build second. CHAN_STATUS, the ECC logs and the counter registers exist for
channels below ``NUM_CHANNELS``, and PORT registers for ports below ``NUM_PORTS``. The others are
unmapped.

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
     - no effect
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
   * - 0x0380
     - ECC_CTRL
     - RWS
     - 0x0000_0300
     - inline ECC enable and column position
   * - 0x0384
     - ECC_FILL
     - RWS
     - 0x0000_0004
     - fill reserve
   * - 0x0388
     - ECC_INIT
     - RWS
     - 0x0004_0000
     - rows filled at initialization
   * - 0x038C
     - ECC_INJECT
     - RW
     - 0x0000_0000
     - check-bit injection
   * - 0x03A0 + 0x8 * c
     - ECC_LOG_ADDR[c]
     - RO
     - 0x0000_0000
     - address of the first error of channel c
   * - 0x03A4 + 0x8 * c
     - ECC_LOG_INFO[c]
     - W1C, RO
     - 0x0000_0000
     - syndrome and kind of the first error of channel c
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
   * - 0x0800 + 0x20 * c + 0x4 * k
     - ECC_CNT[c]_*
     - RO
     - 0x0000_0000
     - ECC counters of channel c, words 0 to 4

Control and status
~~~~~~~~~~~~~~~~~~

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
   * - 2
     - ECC_UNCORRECTABLE
     - RW / W1C
     - 0
     - Set when any channel decodes an uncorrectable word (Inline ECC, Errors).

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
   * - 9
     - REF_LIMIT_LOW
     - RO
     - ``REF_CTRL.POSTPONE_LIMIT`` is not above ``G`` for the channel's active set and derating, so the settings break the rule of Registers, Refresh and the debt can pass the postpone limit. It follows the refresh engine's registered threshold. Until the load step of the first initialization the active set is all zero, so ``G`` is 63 and the bit reads 1.

Timing sets
~~~~~~~~~~~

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
     - Write latency, WR on the command slot to the first write data. It must be at least 2, because the write data is read from the write data buffer in the cycle after the WR.

Reset words: 0x150B_0909, 0x020A_031E, 0x0A06_0304, 0x4402_0411, 0x052C_0487, 0x0404_0704,
0x0008_008B and 0x060C_0750.

Address map
~~~~~~~~~~~

The address map registers are static. Positions count piece address bits, in which byte address
bit 6 is position 0. The column occupies six consecutive positions from COL_POS and the row
eighteen from ROW_POS. With inline ECC on, column bits 5:3 take the three positions from
ECC_CTRL.COLHI_POS instead, and the row field reads those positions as zeros (Inline ECC,
"Address map with ECC"). Each channel, bank-group and bank bit is taken from its own position.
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
~~~~~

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
~~~~~~~~~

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
     - Starting value of every bank's adaptive timeout, in cycles.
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

The page policy closes open rows that the queues no longer need. It closes a row only while no eligible read or write in either queue is waiting for its bank, as a row hit or as a miss. Under the open policy such a row stays open until a miss, a refresh or a sequence closes it. Under the closed policy it is closed as soon as the timing set allows the PRE.

Under the adaptive policy every bank has a timeout of its own, and a row is closed once it has been idle for that many cycles. The idle time counts from the row's ACT and starts again at every RD or WR to the row, the first one included. The policy's PRE is never issued earlier than the timeout after the row's last ACT or CAS. It is issued 3 cycles after that point, or within 3 cycles of the earliest PRE that the timing set allows if that comes later, unless another command takes the slot.

The timeout of a bank starts at ``PAGE_TIMEOUT`` and adapts to the traffic of the bank:

* A RD or WR to a row that has already had one since its ACT is a row hit, and it raises the timeout ``t`` to ``t + floor(t / 4) + 1``.
* A PRE issued for a queued miss to the bank (a conflict), urgent or not, lowers it to ``floor(t / 2)``.

The timeout is kept between ``PAGE_TIMEOUT_MIN`` and ``PAGE_TIMEOUT_MAX``, and ``PAGE_TIMEOUT`` is clamped into that range. When ``PAGE_TIMEOUT_MIN`` is above ``PAGE_TIMEOUT_MAX`` the minimum wins, and every timeout stays at ``PAGE_TIMEOUT_MIN``. Every value of the three fields is legal, equal values included. After reset, and whenever ``PAGE_POLICY``, ``PAGE_TIMEOUT``, ``PAGE_TIMEOUT_MIN`` or ``PAGE_TIMEOUT_MAX`` changes, the timeout of every bank starts again at the clamped ``PAGE_TIMEOUT``. A row that is open at the time is measured against the new timeout from the cycle after the change.

Read and write modes
^^^^^^^^^^^^^^^^^^^^

Each channel issues RD commands only in read mode and WR commands only in write mode. Read mode changes to write mode when the write queue holds ``WR_HIGH_WM`` entries, or when writes are eligible and no read is. Write mode lasts until ``MIN_BATCH`` WRs have issued and then ends at ``WR_LOW_WM``, and it ends at once when no write is eligible. Either mode is held longer for a row that the other mode opened for its queue (see Rows). An entry counts as eligible for these decisions only if its dependencies have issued and its bank holds no row that was opened for the other queue and has not yet had a CAS. The oldest urgent entry (see below) always counts as eligible.

An entry is urgent once it has been queued for ``AGE_CAP`` cycles. Cycles in which a sequence owns the command bus (a switch, initialization, power-down or self-refresh entry and exit), or a PHY update or retraining request has been taken and its acknowledge has not yet fallen, do not count. A read that waits for a write because the write lacks some of its bytes makes that write urgent once the read itself is urgent, and until then the write goes ahead of other writes in write mode. Urgency passes from a write to the reads queued ahead of it to the same address and to the write it is chained behind.

The oldest urgent entry of a channel is the urgent entry that arrived first, over both queues. Arrival order is kept by 14-bit sequence numbers, which order the queued entries only while they span fewer than 8,192 arrivals. The channel arbiter therefore grants no piece while a queued entry is 8,128 or more arrivals older than the next piece. This can happen only when a long PHY hold stops every issue while reads are forwarded from queued writes and writes are merged into them, and it ends when that entry issues. The oldest urgent entry is the only entry that urgency serves at any cost:

* The mode of its queue is kept until its CAS issues.
* The other mode is ended for it once that mode has issued one CAS and no row that the mode before opened for its queue still waits for a CAS (see Rows), or after tRC cycles, or at once when the mode has no eligible entry. When the other mode was itself entered for an oldest urgent entry, it first issues up to ``MIN_BATCH`` CASes while its own queue holds urgent entries and each follows the previous one within tRC.
* Only for it is a row closed that a queued entry still needs, and only it may close a row that has had no CAS since its ACT.

Other urgent entries go ahead of the non-urgent entries of their queue and have no other effect. The hits of a row kept for the queue from the other mode (see Rows) rank with them once the mode has run for tRC cycles.

Rows
^^^^

Every ACT from a queue and every fast-path ACT is issued for one queued or arriving entry. After it, the scheduler issues no PRE to that bank until a RD or WR has used the row, except for the oldest urgent entry. An urgent refresh, precharge-all of a sequence and a retraining hold still close the bank. An ACT is issued only for an entry of the current mode's queue, of the next mode's queue once a change of mode has been decided, or for the oldest urgent entry. A change counts as decided while an ordinary change waits for the rows kept for the current queue (see below) and once an ACT has been issued for the other queue. Before that, the other queue opens a row only for the oldest urgent entry. The fast-path ACT is issued only in read mode and only when no queued write targets the bank.

An ordinary change of mode waits while rows opened for the current queue still wait for their CAS, until the mode has issued a CAS and then for at most 15 cycles, and the ACTs then go to the next mode's queue. A change for the oldest urgent entry does not wait. A change of mode that has opened a row is kept. Once an ACT has been issued for the queue of the other mode, the current queue opens no more rows (the fast path included) other than for the oldest urgent entry. The current mode then ends once it has issued a CAS and every row opened for its own queue has had its CAS, and at the latest after ``MIN_BATCH`` further CASes or tRC cycles, whatever its queue does. This does not apply while the oldest urgent entry is waiting, while a mode entered for it serves its own urgent entries, or while a row of the next paragraph holds the mode.

In the mode of its own queue, a row that was opened for that queue in the other mode holds the mode until its CAS. Once the mode has run for tRC cycles, the row's hits rank with the urgent entries, ahead of the queue's older row hits, and among these the older entry goes first. The mode is not ended while such a row has had no CAS and an eligible entry of the queue hits it. Only the oldest urgent entry of the other queue ends it then, once the mode has run for tRC cycles. The mode entered for that entry ends after its first CAS while the row still waits, as soon as neither the oldest urgent entry nor the batch served for it holds the mode. Rows opened in the mode of their own queue have no such rank. A row opened for the queue of the other mode therefore gets its RD or WR within ``B`` cycles of its ACT (``B`` as in the forward progress bound below). These cycles are counted as for the oldest urgent entry, and the cycles in which an oldest urgent entry is waiting are not counted.

Forward progress bound
^^^^^^^^^^^^^^^^^^^^^^

From the cycle in which an entry becomes the oldest urgent entry of its channel, its RD or WR is issued within ``B + S`` cycles, with the timing values of the active set:

``B = (MIN_BATCH + 3) * tRC + tRCD + WL + tWR + tRTW + tWTR_L + 4 * P + 16``

``P`` is the number of cycles a piece occupies the data bus (2, 4 or 8 at ratio 16, 8 or 4). ``S`` is the sum of the following, counted in the same interval:

* every cycle in which a sequence owns the command bus, a switch holds the queues, or a PHY update or retraining request has been taken and its acknowledge has not yet fallen;
* for every PHY hold (update or retraining acknowledge, or frequency handshake) or power-down exit that leaves the refresh debt ``E`` > 0 credits above the postpone limit in its cycle ``h``, the repayment ``C + K * T``, with ``C``, ``K``, ``T`` and ``h`` as given in Registers, Refresh, counted from ``h``;
* for every other urgent refresh (issued at or above the urgent threshold of Registers, Refresh), every refresh at a bank's own deadline, the all-bank fallback, and every temperature read or calibration command, tRPab + tRFCab;
* every cycle outside a repayment in which such a refresh is requested and not yet issued.

The repayment term counts the credits that accrue while the excess is repaid. In all-bank repayment it is the excess in rounds divided by the share of each derated tREFI that a REFAB leaves free, times tRFCab, plus the close: ``K`` is at most ``ceil((E + 1) * R / (16 * R - tRFCab))`` whenever ``C <= tRFCab``. The refreshes of a repayment are not counted again in the third item.

With the top point's test set and the reset values (tRC 30, ``MIN_BATCH`` 8) and no hold or forced refresh, ``B`` is 402 cycles. A piece is therefore served within ``AGE_CAP`` plus ``B + S`` cycles of its arrival whenever no older entry of its channel is urgent at the time. With inline ECC on, ``B_E`` of Inline ECC takes the place of ``B`` here, in Rows and in the aging bound.

Aging bound
^^^^^^^^^^^

Every request is answered within a bound that follows from the aging of the channel arbiters, the return-buffer quotas and the bound above. It is stated per AXI burst, with the timing values of the active set.

The head of a port's read or write stream waits at the arbiter of its channel. Every cycle in which it is presented there and not granted counts toward ``AGE_LIMIT`` of the port's PORT register, and once the count reaches the limit the head is aged. Aged heads rank above every QoS level and are granted in the order in which they aged, with round robin among heads that aged in the same cycle. A head is granted only while its channel's queue has a free entry, and a read head also needs a free return-buffer line and room under its port's ``RB_QUOTA``. An aged head is therefore passed by at most 2 * ``NUM_PORTS`` - 1 heads that aged before it, whatever its gates do in between. A port whose ``AGE_LIMIT`` is 0 can be held back by higher QoS without limit, and no aging bound applies to its requests.

A piece that has arrived in a channel queue issues its RD or WR within ``D + S`` cycles, where

``D = AGE_CAP + (RDQ_DEPTH + WRQ_DEPTH) * (B + 4)``

The piece is urgent after ``AGE_CAP`` cycles. From then on the oldest urgent entry of the channel is always the piece itself or an older entry, every oldest urgent entry issues within ``B + S`` cycles and the next one is taken within 4 cycles, and at most ``RDQ_DEPTH + WRQ_DEPTH - 1`` entries are older than the piece.

For a read burst of port ``p``, the first R beat is sent within ``(n + 1) * G + S + X`` cycles of the AR handshake, where

``G = AGE_LIMIT + 3 * NUM_PORTS + 2 * D + L + RL + 16``

``n`` is the number of read pieces of port ``p`` whose burst had its AR handshake earlier and has not sent its last R beat by the handshake of this burst. The pieces of a burst are counted as in Supported bursts: one for each run of consecutive beats in one 64-byte aligned block, and one for each beat of a FIXED burst. ``L`` is 0 when every port of the build has a non-zero ``RB_QUOTA`` and the quotas add up to at most 64, the return-buffer lines of a channel, and is ``D + 64 * (64 + NUM_PORTS)`` otherwise. Each piece ahead is waited for in turn. It becomes the stream head, ages, waits at most ``D`` for a queue entry that the heads aged before it have not taken, at most ``L`` for a line that another port still holds, and ``D`` for its RD, and its data leaves through the port's return path.

For a write burst of port ``p``, the B response is valid within ``4 * (AGE_LIMIT + 2 * NUM_PORTS + D + 8) + 4 + S + X`` cycles of the later of its AW handshake and the handshake of its last W beat. A write piece waits at the arbiter only once all its beats are held in one of the port's four staging lines, so at most four pieces of the port, this burst's last piece included, are still to arrive, and the B response is sent once they have.

``S`` is the sum of the ``S`` terms of the forward progress bound over the whole interval. ``X`` counts the cycles of the interval in which the port is held up by its own response channel or by another burst's data on it:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Cycles counted in ``X``
   * - Read
     - Every cycle in which ``s_axi_rvalid_o[p]`` is high. These are the beats of other bursts and the cycles of R backpressure on the port. When ``L`` is not 0, also every cycle in which any port has ``s_axi_rvalid_o`` high and ``s_axi_rready_i`` low, because that port's lines are then held in every channel.
   * - Write
     - Every cycle in which ``s_axi_bvalid_o[p]`` is high. These are the responses of earlier bursts and the cycles of B backpressure on the port.
   * - Both
     - Every cycle from the APB write of ``CTRL.SWITCH`` that starts a switch to the fall of ``STATUS.SWITCH_BUSY``, because the arbiters grant nothing during a switch, its drain included.

The following values hold for the top point's test set (``B`` 402, RL 12) without hold, sequence or refresh, so with ``S`` and ``X`` at 0. ``G`` is given for both cases of ``L``.

.. list-table::
   :header-rows: 1
   :widths: 30 14 18 18 20

   * - Build and settings
     - ``D``
     - ``G``, quotas 0
     - ``G``, quotas set
     - Write bound
   * - Large, reset values
     - 45,984
     - 142,542
     - 92,078
     - 184,276
   * - Large, recommended settings
     - 47,520
     - 147,150
     - 95,150
     - 190,420
   * - Small, reset values
     - 23,248
     - 74,066
     - 46,594
     - 93,300
   * - Small, recommended settings
     - 24,784
     - 78,674
     - 49,666
     - 99,444

The bound charges ``B`` for every older entry of the channel and for every piece ahead, so it is a limit for starvation checks and not a latency figure.

Recommended settings
^^^^^^^^^^^^^^^^^^^^

The reset values are safe for every operating point. For bandwidth under mixed random traffic the following settings are recommended.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Field
     - Value
     - Reason
   * - ``AGE_CAP``
     - 2048
     - Urgent entries change modes and close rows out of turn. A cap well above the queueing delay of the traffic (several hundred cycles at 65% load) keeps them rare, and the bound above still applies.
   * - ``WR_HIGH_WM``, ``WR_LOW_WM``
     - 46, 30 (large build), 22, 14 (small build)
     - A write holds its bank through tWR, so a write mode needs writes in most banks until it ends, and a nearly full write queue keeps them there.
   * - ``MIN_BATCH``
     - 8
     - Enough writes per mode to cover tRTW and tWTR_L, and small enough to keep ``B`` short.
   * - ``PAGE_POLICY``
     - adaptive (2)
     - Random traffic needs a PRE for nearly every piece, and streams keep their rows.
   * - ``FAST_ACT_EN``
     - 1
     - Needed for the idle read latency, and it costs nothing under load because it is taken only when no queued ACT is waiting.

The small build's watermarks are scaled to its 24-entry write queue and have not been measured.

Refresh
~~~~~~~

Refresh is disabled after reset. Debt limits count per-bank refresh credits. No credit accrues before the initialization sequence has completed, so ``REF_CTRL.ENABLE`` may be set in the configuration state, before or after ``CTRL.INIT``, and the channel starts with no debt.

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
     - Refresh per bank. When clear, or when the per-bank constraint below does not hold, only all-bank refresh is used.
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
     - Largest debt outside a PHY hold. Refresh becomes urgent at a threshold below it. Must be above ``G`` (see below).
   * - REF_CTRL
     - 19:16
     - PULLIN_LIMIT
     - 8
     - Largest number of refreshes pulled in ahead of their credit (a REFAB may take the debt to minus 15, see below).
   * - REF_CTRL
     - 29:24
     - PAYDOWN_THRESHOLD
     - 4
     - No effect. Reads back as written. A switch does not wait for the refresh debt to fall (Operating points).
   * - REF_FALLBACK
     - 15:0
     - FALLBACK_CYCLES
     - 4096
     - Cycles at the postpone limit before the all-bank fallback. 0 disables the fallback and the all-bank repayment after a hold.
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

The debt of a channel is zero until its first initialization sequence has completed, so the REFAB of that sequence pays nothing. From then on, one credit is added every derated tREFIpb outside self-refresh (which here lasts from SRE until tXSR after SRX), every REFPB pays one credit and every REFAB pays 16, whichever sequence or engine issues it. A REFPB never takes the debt below minus ``PULLIN_LIMIT``, and a REFAB never below minus ``max(PULLIN_LIMIT, 15)``. A payment beyond the floor is dropped. A REFAB refreshes every bank at once and may be issued at a debt as low as 1 (an urgent or falling-due REFAB, the fallback, or a sequence's REFAB), so with the floor at minus ``PULLIN_LIMIT`` alone a small pull-in limit would drop most of its payment, the credits that accrue during its tRFCab would bring the debt straight back to the urgent threshold and REFABs would follow one another with no traffic between them. A negative debt is set to zero at a self-refresh exit.

In per-bank mode a refresh is requested whenever the debt is above zero. While the channel is idle, further refreshes are pulled in, one after another as the timing set allows, until the debt reaches minus ``PULLIN_LIMIT``. The channel is idle while its read and write queues are empty and no piece is being inserted. Every REFPB of the engine goes to a bank not yet refreshed in the current round. An urgent one goes first to such a bank that has reached its own deadline, and one that is not urgent prefers a closed bank without a pending row hit. A round ends once every bank has had a REFPB in it. A REFAB refreshes every bank once and leaves the round as it is, so the banks still owed a REFPB in the current round keep their turn however REFABs and REFPBs alternate. An open bank without a pending row hit is closed by a PRE first. A pulled-in request that has not been granted when traffic arrives is withdrawn.

In all-bank mode a REFAB is requested once the debt reaches 16, or the urgent threshold below if that is lower. While the channel is idle it is also pulled in, as long as the debt after it is not below minus ``PULLIN_LIMIT``, and open banks are then closed by a PREA first. During power-down, and while an idle channel waits to enter it, only urgent refreshes are requested (Power-down and self-refresh). No refresh is requested in self-refresh.

The rules below use the following values of the active timing set, all in cycles:

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Symbol
     - Value
     - Meaning
   * - ``R``
     - ``floor(T_REFI / 16) >> DERATE[i]``
     - tREFIpb in force, derated
   * - ``P``
     - 2, 4 or 8 at ratio 16, 8 or 4
     - cycles of one piece on the data bus
   * - ``A``
     - ``max(tRAS, tRTP, WL + P + tWR)``
     - longest wait to close a bank after its last ACT or CAS
   * - ``M``
     - ``WL + P + tWTR_L + tMRD + tRTW + 24``
     - longest wait for one temperature read or calibration command
   * - ``D_ref``
     - ``A + max(tRP + tPBR2PBR, tRPab + tRFCab) + 2 * M + 8``
     - longest wait of an urgent refresh
   * - ``D_temp``
     - ``D_ref``
     - longest wait of a temperature read or calibration command

Per-bank refresh keeps up only while REFPBs can be issued clearly faster than credits accrue, so the engine refreshes per bank only while ``8 * tPBR2PBR <= 7 * R``. At equality the debt at the limit would never fall, and with the margin of one eighth every REFPB at the limit repays at least an eighth of a credit. When the constraint does not hold for the ``R`` in force, the engine refreshes all banks as with ``PER_BANK`` clear, and it returns to per-bank refresh once the derating falls. The engine changes mode in the cycle in which the new tREFIpb applies. A request of the mode being left that the scheduler grants in that cycle is still issued, and one that is not granted then is withdrawn. An urgent REFPB is the exception at a rise, because its bank is already blocked, and it is issued as requested unless the debt is at or above ``U``, where the urgent all-bank refresh takes its place. After a fall, the block of an urgent all-bank refresh ends in the next cycle, also when its PREA has already been issued, and every bank takes traffic again except the bank of an urgent REFPB. With the top point's test set (tPBR2PBR 44, T_REFI 1872) per-bank refresh holds up to a derating shift of 1 (``R`` = 58), and all-bank refresh serves a shift of 2 and above. Software that wants per-bank refresh at every temperature must program sets that meet the constraint at the highest derating in use. Refresh of any kind keeps up only while ``A + tRPab + 8 + tRFCab < 16 * R``, which the settings must also meet at that derating.

A refresh is urgent while the debt is at or above the urgent threshold

``U = max(POSTPONE_LIMIT - G, 1)`` with ``G = min(ceil(D_ref / R_hot), 63)``

``G`` is the number of credits that can accrue during ``D_ref`` at the highest derating in use. The settings must meet ``POSTPONE_LIMIT > G``. While they do not, ``CHAN_STATUS.REF_LIMIT_LOW`` is high, a refresh is urgent from a debt of 1, and outside the two cases below the debt stays at or below ``G + 1``, above the limit. ``R_hot`` is ``floor(T_REFI / 16) >> S`` of the active set, where ``S`` is the largest ``DERATE[i]`` while ``TEMP_ENABLE`` is set and 0 while it is clear. If the table is rewritten below the shift in force, ``S`` is that shift until a temperature read sets a new one. The engine takes up to 20 cycles to follow a change of the active set, of the table or of ``TEMP_ENABLE``. With the top point's test set ``G`` is 3 at a shift of 0, 5 at 1, 10 at 2 and 21 at 3, so with the reset ``POSTPONE_LIMIT`` of 32 a refresh becomes urgent at a debt of 29 when every table entry is 0, and at 11 when the table holds a shift of 3.

An urgent refresh goes ahead of traffic and is not held for an idle read. In per-bank mode its bank is blocked to new ACTs and CAS commands and closed by a PRE if it is open. Once that bank is closed, ACTs to the other banks are held back from tFAW cycles before tPBR2PBR allows the REFPB until it is issued, so that tRRD and tFAW do not delay it. In all-bank mode every bank is blocked and closed by a PREA, and the REFAB follows even when the debt is below 16. The block lasts until that REFAB is issued, or until all-bank refresh is no longer wanted, as after a fall of the derating into per-bank refresh. The first urgent refresh is issued within ``D_ref`` cycles of the credit that brought the debt to ``U``. While the debt stays at or above ``U``, every further one is issued within ``T`` cycles of the one before, with ``T`` as in the repayment table below (tRFCab in all-bank mode), and a temperature read or calibration command issued between them adds at most ``M``. Not counted are the cycles in which a sequence runs, a PHY update or retraining request has been taken and its acknowledge has not yet fallen, or the channel is in self-refresh.

For per-bank refresh the settings must also meet ``A + tRP + 8 <= R`` at the highest derating in use, so that ``T`` is at most ``R``, as tRFCab is below ``16 * R`` for all-bank refresh. Every project set meets it (42 to 49 cycles against an ``R`` of 58 at a shift of 1). With these settings, a ``POSTPONE_LIMIT`` above ``G``, and ``TEMP_INTERVAL`` and ``CAL_INTERVAL`` of at least ``D_ref`` each, the debt is never above ``POSTPONE_LIMIT`` apart from the two cases given in Refresh (PHY interface): after a PHY hold that began below the limit, and by one credit after a power-down entry and exit, each until the debt is next below the limit. The first urgent refresh comes before the credit that would pass the limit, because ``G * R_hot >= D_ref``, and every further one pays a credit at least as fast as one accrues. A hold requested at the limit therefore waits at most ``D_ref`` cycles for the debt to fall below it.

While the debt is above the postpone limit, which happens only after a PHY hold or a power-down exit, the engine repays the excess at the highest rate that the timing set allows and then returns to its normal requests. It repays with all-bank refresh when ``tRFCab < 16 * tPBR2PBR``, which holds for every project set, and the all-bank fallback is enabled (``FALLBACK_CYCLES`` not 0). Otherwise, and in particular with the fallback disabled, it repays with per-bank refresh. Every refresh of the repayment is urgent.

.. list-table::
   :header-rows: 1
   :widths: 40 16 14 30

   * - Repayment
     - Step ``T``
     - Credits ``s``
     - Close ``C``
   * - all-bank: every bank blocked, a PREA if a bank is open, then REFABs back to back
     - tRFCab
     - 16
     - ``A + tRPab + 8``
   * - per-bank: urgent REFPBs, each bank closed first if open
     - ``max(tPBR2PBR, A + tRP + 8)``
     - 1
     - ``A + tRP + 8``

Let ``h`` be the first cycle after the hold in which the engine may issue a command (no acknowledge high or fallen in the cycle before, no sequence owning the command bus), and ``E`` the debt in cycle ``h`` less ``POSTPONE_LIMIT``. The first refresh of the repayment is issued by cycle ``h + C`` and each further one within ``T`` cycles of the one before. The credits that accrue meanwhile, at most ``1 + (C + (k - 1) * T) / R`` up to the ``k``-th refresh, are repaid with the excess. The debt is therefore at or below the postpone limit from the ``K``-th refresh on, which is issued by cycle ``h + C + (K - 1) * T``, with

``K = max(1, ceil(((E + 1) * R + C - T) / (s * R - T)))``

and the last refresh of the repayment has completed by ``h + C + K * T``. A temperature read or calibration command may be issued between two refreshes of the repayment (see below), and each one delays the rest by at most ``M`` cycles. As an example, with the top point's test set, a derating shift of 2 (``R`` = 29) and ``E`` = 64, ``C`` is 44, ``K`` is 6, the debt is back at the limit by ``h + 719`` and the repayment ends by ``h + 854``.

With ``TEMP_ENABLE`` set, the engine requests an MRR of ``TEMP_MR_ADDR`` every ``TEMP_INTERVAL`` cycles. Read data returns in issue order. A temperature MRR issued in cycle ``s`` skips the data of every earlier MRR whose last data cycle is ``s - 1`` or later, whether a sequence or an earlier temperature read issued it, and takes the value from the first data cycle of its own MRR. An earlier temperature read skipped in this way sets no derating. The value is masked with ``TEMP_MASK``, shifted right by ``TEMP_SHIFT``, and its low three bits select ``DERATE[i]``, which shifts T_REFI right. The new tREFIpb applies from the third cycle after the last data cycle of that MRR, and the interval that is running is measured against it, so a credit falls due at once if the interval has already reached the new value. Clearing ``TEMP_ENABLE`` returns the shift to 0. At the ports this is seen as the spacing of refresh credits, and so of REFPB commands, after the data of the engine's own MRR.

Temperature reads fall due every ``TEMP_INTERVAL`` cycles, counted from the cycle in which ``TEMP_ENABLE`` is set, and calibration commands every ``CAL_INTERVAL`` cycles in the same way. A late command does not move the next due cycle. A due temperature read or calibration command waits behind at most one refresh: once a refresh has been issued while one of them is due, or was in progress when it fell due, both go ahead of every refresh, the urgent ones included, and a refresh that is not urgent and has not yet been granted gives way to them. A temperature read or calibration command that has been requested for eight cycles blocks every bank to traffic until it is issued, so the data bus drains for it. Each counts as a RD, so at an interval shorter than tRTW they would hold off every WR. After a run of eight of the engine's temperature reads and calibration commands, each after the first within tRTW cycles of the one before, the next one therefore waits until at least ``tRTW + 2`` cycles after the last, so that a WR can issue. A due temperature read or calibration command is issued within ``D_temp`` cycles of falling due, not counting the cycles in which a sequence runs, a PHY update or retraining request has been taken and its acknowledge has not yet fallen, or the channel is in self-refresh. One that falls due in power-down wakes the channel (Power-down and self-refresh), and the cycles of the exit sequence are not counted. Two consecutive temperature reads are thus at least ``TEMP_INTERVAL - D_temp`` and at most ``TEMP_INTERVAL + D_temp`` cycles apart, plus the cycles not counted between their due cycles. With the top point's test set ``D_temp`` is 289 cycles. A read due while the previous one is still waiting is merged with it.

Power and PHY
~~~~~~~~~~~~~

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
     - Cycles within which a PHY update or retraining request is granted (Update and retraining).
   * - PHY_LOCK
     - 15:0
     - LOCK_TIMEOUT
     - 4096
     - No effect. The frequency handshake waits for ``phy_freq_ack_i`` without limit.

Sequence table
~~~~~~~~~~~~~~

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

Inline ECC registers
~~~~~~~~~~~~~~~~~~~~

ECC_CTRL, ECC_FILL and ECC_INIT are static. ECC_INJECT can be written at any time, and the
logs exist for channels below ``NUM_CHANNELS``. The behaviour behind these fields is given in
Inline ECC.

.. list-table:: Inline ECC registers (0x0380)
   :header-rows: 1
   :widths: 18 10 16 10 10 36

   * - Register
     - Bits
     - Field
     - Access
     - Reset
     - Description
   * - ECC_CTRL
     - 0
     - ECC_EN
     - RWS
     - 0
     - Inline ECC on.
   * - ECC_CTRL
     - 13:8
     - COLHI_POS
     - RWS
     - 3
     - Position of column bit 3. Column bits 5:3 take the three positions from it.
   * - ECC_FILL
     - 3:0
     - FILL_LINES
     - RWS
     - 4
     - Return-buffer lines per channel reserved for fills. 0 acts as 1.
   * - ECC_INIT
     - 18:0
     - INIT_ROWS
     - RWS
     - 262144
     - Rows from row 0 of every bank that initialization fills with zero. Values above 262,144
       act as 262,144.
   * - ECC_INJECT
     - 0
     - ARM
     - RW
     - 0
     - Corrupt the next check WR of channel CHANNEL, other than those of the zero fill.
       Cleared by the controller in the cycle after that check WR issues. An APB write
       completed in the cycle of the check WR wins.
   * - ECC_INJECT
     - 1
     - TWO_BITS
     - RW
     - 0
     - Invert BIT_B as well as BIT_A.
   * - ECC_INJECT
     - 5:4
     - CHANNEL
     - RW
     - 0
     - Channel whose check WR is corrupted. A channel at or above ``NUM_CHANNELS`` is never
       corrupted.
   * - ECC_INJECT
     - 10:8
     - BIT_A
     - RW
     - 0
     - Check bit inverted in every check byte that the check WR writes.
   * - ECC_INJECT
     - 14:12
     - BIT_B
     - RW
     - 0
     - Second check bit inverted when TWO_BITS is set.

.. list-table:: ECC_LOG_ADDR[c] (0x03A0 + 0x8 * c)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Bits
     - Field
     - Access
     - Description
   * - 5:0
     - COL
     - RO
     - Column piece of the logged data RD.
   * - 7:6
     - BA
     - RO
     - Bank.
   * - 9:8
     - BG
     - RO
     - Bank group.
   * - 27:10
     - ROW
     - RO
     - Row.

.. list-table:: ECC_LOG_INFO[c] (0x03A4 + 0x8 * c)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - VALID
     - W1C
     - The log holds an error. Writing 1 clears VALID and OVERFLOW and opens the log for the
       next error.
   * - 1
     - OVERFLOW
     - RO
     - A further error was found while VALID was set.
   * - 2
     - UNCORRECTABLE
     - RO
     - The logged word was uncorrectable (poisoned included).
   * - 3
     - FILL
     - RO
     - The logged data RD was a fill.
   * - 6:4
     - WORD
     - RO
     - Index of the logged word in the piece.
   * - 15:8
     - SYNDROME
     - RO
     - Syndrome of the logged word.

Every field of ECC_LOG_ADDR and ECC_LOG_INFO resets to 0, and ECC_LOG_ADDR and the fields other
than VALID keep their value when VALID is cleared.

Counters
~~~~~~~~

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

The ECC counters of each channel follow SNAPSHOT and COUNTER_CLEAR like the counters above. An
error is counted in the cycle in which its data RD's data is decoded, and a snapshot captures the
errors decoded up to and including the cycle of its pulse. With ECC off they stay at zero.

.. list-table:: ECC_CNT[c] registers (0x0800 + 0x20 * c)
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Name
     - Bits
     - Description
   * - 0x00
     - ECC_CORRECTED
     - 31:0
     - Needed words of data RDs and fills that decoded as corrected.
   * - 0x04
     - ECC_UNCORRECTABLE
     - 31:0
     - Needed words of data RDs and fills that decoded as uncorrectable, poisoned words
       included.
   * - 0x08
     - ECC_CHECK_RDS
     - 31:0
     - Check RD commands.
   * - 0x0C
     - ECC_CACHE_HITS
     - 31:0
     - Data RDs of reads and fills whose entry issued no check RD of its own.
   * - 0x10
     - ECC_CHECK_WRS
     - 31:0
     - Check WR commands, those of the zero fill included.

``ECC_CHECK_RDS + ECC_CACHE_HITS`` is at least the number of data RDs (``RD_CAS - ECC_CHECK_RDS``)
once every queued read has issued. It exceeds that number by the check RDs that reads and fills
issue again after their line was replaced (Inline ECC, Reads).
