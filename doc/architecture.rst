Microarchitecture
=================

Yarker-DMC runs on one clock. Six AXI4 ports feed four independent channels, and each channel drives its own command-level PHY interface. Everything behind the port front ends works on 64-byte pieces. One BL32 column command on an x16 device moves one piece, so at 16 beats per cycle a piece occupies the data bus for two cycles, and 61.4 GB/s is one piece every two cycles on each of four channels.

.. code-block:: text

    AXI port 0..5                          channel 0..3
    +-----------------+  pieces  +--------------------------------------------------+
    | ydm_port        |--read--->| ydm_port_arb | ydm_txq      | ydm_sched | ydm_phy_if|--> PHY
    |  AR/AW split    |--write-->|  1 grant     |  read CAM    | 2 slots   |  slots,   |<-- PHY
    |  ydm_addr_map x2|          |  per cycle   |  write CAM   | ydm_timing|  RL, WL,  |
    |  W staging      |          |              |  hazards     | ydm_refresh  update |
    |  tags, R, B     |<-R lines-| ydm_rdret (64 x 512)  <-- read data               |
    +-----------------+          | ydm_wrdata (WRQ x 576) --> write data            |
                                 | ydm_seq, ydm_counters                            |
                                 +--------------------------------------------------+
    APB4 --> ydm_regs --> configuration, sequence table      ydm_opctl: global sequences

Hierarchy
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - ``ydm_top``
     - 1
     - Reset synchronizer, registers, global coordinator, ports, channels, grant fan-in
   * - ``ydm_port``
     - one per port
     - AXI4 slave, burst queues, read and write splitters, two address maps, W staging lines, B response FIFO, port-tag table, R sequencer
   * - ``ydm_addr_map``
     - two per port
     - Channel, bank group, bank, row and column bit selection, XOR bank hashing, range check
   * - ``ydm_channel``
     - one per channel
     - The channel units below
   * - ``ydm_port_arb``
     - one per channel
     - One grant per cycle among the read and write streams of every port, by QoS with aging, gated by queue room and return-buffer quota
   * - ``ydm_txq``
     - one per channel
     - Read and write CAMs, sequence numbers, age matrices, row-hit bits, hazard tracking, the two insertion stages
   * - ``ydm_sched``
     - one per channel
     - Two-stage pick pipeline, read and write modes, page policy, in ``ydm_sched_select`` the stage 2 candidates and picks, and in ``ydm_sched_issue`` the command masks and slot packing
   * - ``ydm_timing``
     - one per channel
     - Open rows, per-bank and channel timing counters, the active timing set
   * - ``ydm_refresh``
     - one per channel
     - Bank choice, refresh requests and bank blocking, temperature reads and derating, calibration, and in ``ydm_refresh_credit`` the credit interval, debt, all-bank fallback and per-bank rounds and ages
   * - ``ydm_seq``
     - one per channel
     - Microcode engine, idle timers, power state
   * - ``ydm_phy_if``
     - one per channel
     - Command slots, read-order FIFO, read data assembly, write data timing, update and retraining arbitration
   * - ``ydm_rdret``
     - one per channel
     - 64-line return buffer, line free list and quotas, read-out to the ports
   * - ``ydm_wrdata``
     - one per channel
     - Write data buffer, in-flight write FIFO, serializer, forward engine
   * - ``ydm_ecc_read``
     - one per channel
     - ECC cache (``ydm_ecc_cache``) and the allocation of check RD lines on the slots
   * - ``ydm_ecc_read_check``
     - one per channel, in ``ydm_phy_if``
     - Decode stage of read data (two ``ydm_ecc_dec``), error bit and error events
   * - ``ydm_ecc_wcheck``
     - one per channel
     - Encode stage and check bytes of the write slots, check WR payload and injection
   * - ``ydm_counters``
     - one per channel
     - Performance counters and snapshot
   * - ``ydm_ecc_counters``
     - one per channel
     - ECC counters and snapshot
   * - ``ydm_ecc_zero``
     - one per channel
     - Zero fill of the programmed rows after each initialization with ECC on
   * - ``ydm_regs``, ``ydm_opctl``
     - 1 each
     - APB4 register block (word layouts of its registers in ``ydm_regs_pkg``), global coordinator of initialization, switches and drain

Read path
---------

The front end accepts AR into a burst queue. An AR that finds the queue empty goes to the splitter in the cycle it is accepted and is stored only if it needs more than that cycle. The splitter emits one read piece per cycle in AR order and takes a port tag for each from a free list of 64. Each tag records its ID and the tag of the youngest outstanding piece of the same ID. The piece is mapped by ``ydm_addr_map`` and waits in the stream head register for its channel's arbiter.

The arbiter grants a read only when the read queue has room and the port is under its return-buffer quota of that channel. The grant allocates a return-buffer line, so every queued read owns the line that its data will land in. The grant is registered and enters insertion stage 1 in the next cycle. When the piece's bank is closed and the timing engine allows it, the scheduler issues the piece's ACT from the registered grant in that same cycle (the fast path), ahead of the queues. The fast path leaves from the register rather than from the arbitration cycle because arbitration and slot packing together do not fit in one cycle at 480 MHz.

The scheduler issues the RD, and the PHY interface pushes the owner (port, tag, line) into an in-order FIFO. Read data returns in issue order. The PHY interface assembles a piece and presents it in the cycle that its last part arrives. The return buffer writes the line, and the same cycle broadcasts the owner and the data to the ports. The owner port records where its tag's data is. When its R channel is idle and the tag is the next one to send, it takes the data directly and frees the line (cut-through). Otherwise its R sequencer reads the line later through the channel's read port, which serves one port per cycle in round robin, into a double-buffered piece register. A tag can be read out once its predecessor of the same ID is in the piece register, so a full-width burst streams one beat per cycle.

The owner reaches every port's tag table in the cycle of the last read data, so the path from the in-order FIFO to the ports starts at flops. The FIFO (``ydm_fifo_head``) presents its head from a register, which is loaded from the array entry behind the head when the head leaves, or from the push when that entry is written in the same cycle. The parts of a piece arrive in consecutive cycles and every piece has at least two, so the PHY interface registers one cycle ahead that the next read data completes a piece, and the head entry does not change in between. The return line's valid is registered in the same way. Nine flop copies of it select between the read fill and a forward fill in the return buffer, one for the owner and the flags and one for each 64 bits of data, and synthesis keeps them apart. None of this adds a cycle to a read.

The timing engine's data counter ends RL + n cycles after a RD and cannot see a delay that the PHY adds. The PHY interface therefore gives ``rd_expect_o``, high while its in-order FIFO holds an entry, taken from the FIFO's count register. The timing engine folds it into its data idle flag (``data_idle_o``), its idle flag (``idle_o``) and its power-state ready bit. The sequencer's load step waits for ``data_idle_o``, and the frequency request and the idle launch of power-down wait for ``idle_o``. The update arbiter waits for the FIFO itself. The load only enables the flops of the active set and its derived spacings, which are computed from the programmed set, so the load condition is not on the adder paths. Assertions check that a piece starts no earlier than RL cycles after its RD and that the active set changes only in a cycle after one without data in flight.

Write path
----------

W beats are written into one of four 64-byte staging lines of the port. A write piece is offered to its channel only when its line holds every beat that falls in it. When it is granted, the port drives the line's data and strobes in the next cycle, the write data buffer copies them into its insertion register, and the staging line is free. In insertion stage 2 the buffer writes the register into the slot of the new entry, or of the merge target, which is the write queue entry index. The B response of a burst is sent once its last piece has been granted. Pieces of one port enter the channel queues in AW order, so B responses leave in AW order.

When a WR issues, the buffer reads its slot in the next cycle into the in-flight write FIFO, and the queue entry is free. The PHY interface signals the start of write data WL cycles after the WR, and the buffer serializes the piece at 256, 128 or 64 bits per cycle with the inverse of the strobes as the data mask.

Queues and hazards
------------------

Each channel numbers the pieces that it inserts from one counter shared by the read and write queues. The arbiter inserts at most one piece per cycle, so the arrival order is total. Age matrices order the entries, and the sequence numbers are kept for assertions, for the proof and for comparing the ages of a read and a write. Insertion takes two stages. Stage 1 compares the piece's address with both queues and with the piece in stage 2. Stage 2 decides as follows.

.. list-table::
   :header-rows: 1

   * - Case at insertion
     - Action
   * - Write, no queued write to the address
     - New entry, marked latest for the address. Its WAR vector holds every queued read to the address.
   * - Write with a full mask, the latest write to the address is not pinned, was not picked in this or the previous cycle, and no queued read matches
     - Merge: the new data overwrites the latest entry's slot, and the entry keeps its place.
   * - Any other write to a queued address
     - New entry chained behind the latest write (WAW predecessor), which loses its latest mark. Its WAR vector holds every queued read to the address, including held reads.
   * - Read, no queued write to the address
     - New read entry
   * - Read, the latest matching write covers every byte the read needs
     - Forward: no read entry. The write is pinned, and the forward engine copies its slot into the read's return line.
   * - Read, the latest matching write does not cover it
     - New read entry, held on the latest write, eligible when that write issues

A write is eligible when its WAR vector is empty, its WAW predecessor has issued and it is not pinned. The RD of a read clears its bit in every WAR vector. Every dependency points at an older entry, so the oldest entry can always go. The scheduler changes the queues while a piece is between the two stages. Stage 2 sees the picks of earlier cycles in the queue state, so a write picked in the previous cycle is gone and a read picked then is in no WAR vector. Stage 2 decides from registered state only and does not see the picks of its own cycle, to keep the pick off the path into the queue entries. A pin or merge blocks that cycle's pick of its write, so the write stays queued. Otherwise a new entry can name a read or write that is picked in the same cycle, as a WAR bit, a WAW predecessor or a hold. The queues clear such a bit one cycle later from their registered pick, and the new entry is not eligible until then. A slot freed by a pick is not handed out in the next cycle, so the bit never names a newer entry.

The block of a pin or merge target (``wr_cas_block``) is decided in stage 1 and registered, so the write CAS pick and the write queue's entry updates start from flops. Stage 1 blocks one write for the next cycle, the write that its piece could pin or merge into in stage 2. That is the latest write to the piece's address when the piece is a write with a full mask, or a read whose bytes that write covers. When the piece in stage 2 is a write to the same address, the latest write is the slot that stage 2 writes in that cycle (its new entry or merge target). Otherwise it is the latest write that matches in the queue, if that write is open to the piece. Stage 2 pins or merges only into a write that stage 1 blocked, and otherwise queues the piece as a held read or a chained write. A write picked in the cycle of stage 1 is gone when stage 2 decides.

The block is exact for safety and may be wider than needed. Only a write inserted to the same address takes the latest mark, so the latest write in the cycle of stage 2 is the one that stage 1 found, or the slot that stage 2 wrote in the stage 1 cycle. Both stages use one rule for which writes are open. A write is closed to pins when it is refused (see below) or was left out of a check WR, and closed to merges also when its data WR has issued or it writes a word in part. Each of these lasts until the write leaves the queue, because aging and a held read last until it issues. Fill-pending is not part of the rule, because a fill can end between the two stages, and stage 2 turns a forward away while its write is fill-pending. Therefore every write that stage 2 can pin or merge into was blocked, and the check in stage 2 never turns a pin or merge away (``block_ahead_a`` and ``target_blocked_a``, proved by ``make formal`` with ECC off and checked to the harness depth with ECC on). The block is kept when stage 2 then neither pins nor merges, because the forward engine had no room, the write was pinned to its limit, or a read to the address was queued. Such a write waits one cycle. A pinned write is also blocked in the cycle after the pin, because the scheduler's registered ready vectors still show it ready.

An entry older than the programmed age cap is urgent. The age is kept as a deadline against a channel time that stops while a sequence owns the command bus or a PHY update is acknowledged, so a long hold does not make every queued entry urgent at once. A held read makes its write rank first in write mode, and makes it urgent only once the read is urgent by age, so a read after a partial write does not force a pair of turnarounds. Urgency passes from a write to the reads of its WAR vector and to its WAW predecessor, so an urgent entry never waits behind one that is not. A write that was urgent or held on in the previous cycle takes no new pin or merge (a register in ``ydm_txq_urg``), so that reads forwarded from it or full writes merged into it cannot keep it from issuing. Stage 1 does not block such a write, and reads that poll its address enter held and full writes to it chain behind it.

Scheduler
---------

The scheduler is a two-stage pipeline. Stage 1 registers ready vectors from registered state: each entry's valid, eligible and row-hit bits, and the timing engine's bit for its command two cycles ahead. Stage 2 masks them with the commands on the slots in the current cycle (the entry just issued, its bank, every ACT candidate after an ACT or refresh, every CAS candidate after a CAS, and the bank of a PRE), picks the oldest ready entry through the age matrix and loads the slots. Every timing value is at least two cycles, so the one-cycle mask is exact.

The candidate masks and the maintenance and fast-path grants of stage 2 wait for no pick. Urgent entries are ranked ahead of the others by a matrix formed from the registered urgent bits and the age matrix, so the pick is one search over the candidates. A sequencer request keeps every other command off the slots from the cycle it is raised until it is granted. ACTs are barred anyway while a sequence runs, and a switch drains or holds the queues first. An initialization sequence also bars the PREs of stage 1 (``pre_hold_i``, from the sequencer's ``init_own_o``), because no command may meet the PHY initialization handshake, and the timing engine marks every bank closed while ``phy_init_start_o`` is high, because the handshake resets the device. A per-bank maintenance command (PRE or REFPB) waits while stage 1 registered a CAS candidate in its bank, and a PRE also while stage 1 registered an ACT candidate there, so the candidates need no mask from the maintenance timing check. A refresh never shares a cycle with an ACT. The refresh engine chooses between PRE and REFPB from the open banks of its cycle, so an ACT placed by stage 2 in that cycle can open the bank of an urgent REFPB under its hold. Stage 2 then closes that bank with a PRE of its own, because the hold keeps every CAS and PRE of the queues out of it and the REFPB would otherwise wait on the open bank. The fast-path ACT is taken only when stage 1 registered no ACT candidate, so the fast path and the maintenance grant are decided from registered state and the timing check alone.

At most one CAS and up to two commands issue per cycle. The CAS comes from the queue of the current mode, urgent entries first, then row hits, then age. A slot without a CAS carries a second row command. Sequencer commands come before maintenance commands, and maintenance commands before row commands. The hits that bar a conflict PRE are taken per bank from the ACT mode's queue.

Read mode changes to write mode at the write high watermark, or when writes are eligible and no read is. Write mode lasts at least the minimum batch and ends at the low watermark, or at once when no write is eligible. The batch counts writes issued.

Forward progress rests on six rules, which ``ydm_sched_mode`` and the precharge requests of ``ydm_sched`` carry out.

* The oldest urgent entry of the channel, by arrival order over both queues, is taken from the registered oldest eligible urgent entry of each queue and their sequence numbers, two cycles behind the queues. A sequence-number check drops it when its slot has been picked or refilled since. It alone holds its mode until its CAS issues, and only its miss raises an urgent PRE, which may close any row. Its bank takes no CAS and no ACT for another entry, except the first CAS of a row that was opened before. Other urgent entries rank first in the picks and do nothing else.
* A row opened by a queue ACT or the fast path is kept for its CAS. The bank's kept bit, set by the ACT and cleared by the first CAS to the bank or by a maintenance close, bars the conflict and page-policy PREs. A kept bit also falls when no queued entry hits the row three cycles after the ACT, which happens when the fast path's piece was forwarded instead of queued.
* ACT candidates come from the queue of the ACT mode (the current mode, or the next one once a change has been decided), and from the other queue only for the oldest urgent entry. The fast path works only in read mode and only when no queued write targets the bank.
* A change of mode that has opened a row is kept. An ACT on the slots for the queue that is not the current mode's sets a commit flag in ``ydm_sched_mode``. From then on the ACT mode is the next one, so the current queue opens rows only for the oldest urgent entry and the fast path is off, and the mode ends once it has issued a CAS and no row kept for it waits for a CAS, or after the minimum batch of further CASes or tRC cycles. The flag does not end a mode that holds the oldest urgent entry or serves a batch for it, and it is cleared at every change of mode.
* A row opened for the queue of the other mode is marked per bank (``cross_q`` in ``ydm_sched``) until its CAS or its close, as the kept bit is. Once the mode of the row's queue has run for tRC cycles (a registered flag of ``ydm_sched_mode``), stage 1 puts the hits of a marked row into the first rank of its queue with the urgent and held-on entries, through the registered rank bits, so the pick gains no logic and such rows go before older row hits. The rank waits for tRC so that in ordinary traffic, where such rows are used early in the mode anyway, the picks keep their age order. A registered summary per queue (a marked row with an eligible hit) holds that mode: an ordinary change or the end of a kept change waits for it without a limit, and the other queue's oldest urgent entry ends the mode only after tRC. A mode entered for that urgent entry while a marked row of the other queue still waits ends after its first CAS, once the oldest urgent entry and its batch no longer hold it.
* A mode is ended for the other queue's oldest urgent entry once it has issued one CAS and no marked row of its queue waits, or has run for tRC, and at once when it has no eligible entry. An entry whose bank holds a row kept for the other queue does not count as eligible in any mode decision, except the oldest urgent entry, which always counts. A mode that was entered for an oldest urgent entry first serves its own queue's urgent entries, up to the minimum batch and as long as each CAS follows the previous one within tRC, so a backlog of urgent entries after a long hold is not served with a turnaround between each pair.

When a bank is chosen for a refresh that is not urgent, the oldest urgent entry's miss counts as a pending hit in the vector that the scheduler gives the refresh engine, so its bank is not preferred.

The mode logic sees the CAS picks a cycle late, from the registered picks that also mask stage 2. The write CAS pick waits on the merge and forward block of insertion stage 2, and that path does not fit in one cycle in front of the mode registers. The oldest urgent entry's hold ends when its valid bit drops, the cycle after its pick, and the batch and CAS counts of a mode are a cycle behind.

An ordinary change of mode waits while kept rows of the current mode still wait for their CAS, until the mode has issued a CAS and then for at most 15 cycles, and the ACTs already go to the next mode's queue in that time. A change for the oldest urgent entry does not wait.

Four assertions check the rules in every simulation: ``kept_row_a`` (no PRE of the scheduler closes a kept row except for the oldest urgent entry), ``urgent_mode_kept_a`` (a mode is not ended while the oldest urgent entry is in its queue), ``urgent_bound_a`` (the oldest urgent entry issues within ``B + S`` of the specification's scheduler section, where the cycles of ``S`` are not counted and each maintenance command that ``S`` names raises the limit) and ``kept_cas_bound_a`` (a row kept for the queue of the other mode has its CAS within ``B``, counted in the same way and not while an oldest urgent entry waits). ``cross_row_kept_a`` in ``ydm_sched_mode`` checks that only the oldest urgent entry ends a mode while a marked row of its queue waits.

Refresh and maintenance
-----------------------

The refresh engine earns one credit every derated tREFIpb once initialization has completed, and its debt moves between minus the pull-in limit and the postpone limit. A REFAB is the exception, as it may pay down to minus 15. Its payment is floored there rather than at the pull-in limit, because an urgent REFAB at a debt of 1 would otherwise pay only a few credits while more accrue during its tRFCab, and REFABs would follow one another with no traffic between them. Below the urgent threshold it offers a refresh to a closed bank without pending row hits when credit is owed, and pulls refreshes in only while the channel is idle. From the threshold on, or when a bank reaches its own deadline, the target bank is blocked for traffic, closed and refreshed, and the request goes ahead of every row command.

The timing engine counts a REFPB toward tRRD and tFAW like an ACT, so an ACT issued a cycle before the REFPB's tPBR2PBR ends pushes the REFPB back by a cycle, and four ACTs inside tFAW push it back further. Urgent REFPBs at tPBR2PBR spacing would then miss their step. Once the bank of an urgent REFPB is closed, ``ydm_refresh`` therefore raises ``act_block_o`` from tFAW + 2 cycles before the spacing ends, which covers the two-cycle lookahead of the ready vectors, until the REFPB issues. The channel clears the ACT-ready vector with it, so the scheduler and the fast path issue no ACT in that time. Traffic keeps its CAS commands.

The threshold lies ``G`` credits below the postpone limit, where ``G`` is the number of credits that accrue during the longest wait of an urgent refresh (``D_ref``) at the hottest entry of the derating table. An urgent refresh can wait that long for a bank with a recent write, a REFAB in progress and the temperature read and calibration that go ahead of it, and ``D_ref`` is longer than a credit interval at every derating. A refresh made urgent only at the limit would let the debt pass it by several credits. ``ydm_refresh_credit`` registers ``D_ref`` from the active set in two adder stages and finds ``G = ceil(D_ref / R_hot)`` by a restoring division that takes one quotient bit a cycle and starts again as soon as it ends. The result changes only with the set or the table, so a seven-cycle division is enough, and the request logic compares the debt with a registered threshold. ``CHAN_STATUS.REF_LIMIT_LOW`` is registered beside the threshold from the same difference of the limit and ``G``, and the channel puts it into the sequencer's status word.

The round is a vector of one bit per bank, set by the bank's REFPB and cleared once every bit is set. A REFAB resets every bank's age but leaves the vector alone. Restarting the round at a REFAB would send the next REFPBs to the low banks again, and a bank late in the bank order would lose its turn at every repayment after a PHY hold. The urgent pick takes the banks at their own deadline that the round still owes before any other bank. A long PHY hold takes every bank past its deadline, and a REFPB to a bank already refreshed in the round does not count toward it, so the banks still owed would otherwise fall behind by a refresh at every hold.

The per-bank constraint is registered from the derated interval, so the mode follows a change of the derating three cycles after the MRR data. The all-bank block (``all_block_q``) is set with the request of an urgent all-bank refresh and cleared by the REFAB or as soon as no all-bank refresh is wanted (fallback, repayment or all-bank urgency). A request of the other mode that is still waiting for its grant is withdrawn when the mode changes: a PREA or REFAB on a return to per-bank refresh, and a PRE or REFPB that is not urgent on a change to all-bank refresh. An urgent REFPB keeps its request, because withdrawing it would leave its bank blocked until the next REFAB. The block must end with the want, because a fall of the derating between the PREA and the REFAB would otherwise keep every bank blocked while the per-bank REFPBs that follow pay the debt down, one every tPBR2PBR with no traffic between them.

The credit interval, the debt, the fallback timer and the per-bank rounds, ages and refresh-busy counters are kept in ``ydm_refresh_credit``, which sees only the commands on the slots, the power state and the derating shift. ``ydm_refresh`` chooses the bank, raises and withdraws the request, blocks banks and runs the temperature and calibration timers. The MRR data carries no tag, so the engine counts the MRRs in flight when its temperature read is granted and takes the value from the data that follows them.

The sequencer ends ``OP_DRAIN`` on the channel's idle flag alone and ``OP_HOLD`` after its own cycle and wait. The refresh engine knows nothing of the drain and refreshes between its CAS commands as it does under any traffic. A pay-down after the last CAS would cost one REFPB per tPBR2PBR (44 cycles at every project point) or a REFAB of tRFCab, which a switch time of 150 cycles cannot absorb, so none is made. The rise of the debt during the PHY lock is covered by the hold headroom, as for an update.

The update arbiter in ``ydm_phy_if`` takes a request only while the channel is active, no sequence runs or waits to run, and the debt is below the postpone limit. A hold keeps every command off the slots except the arbiter's own PREA for a retraining, and neither that PREA nor a power-down exit could issue under a hold taken in power-down. A request in power-down or self-refresh is therefore only pending (``upd_pending_o``), which wakes the channel through the exit sequence, and the request can be taken in the first cycle after the exit. The idle timers launch no entry sequence while a request is pending, also in the cycle in which it rises. The sequencer also takes the arbiter's hold (``upd_hold_o``) and stops its idle count for the whole hold. An entry launched while an acknowledge is high would wait for the hold to end and then power the channel down with whatever refresh debt the hold left. The hold starts in the cycle after the request is taken, and a command granted in the cycle of the request still reaches the slots, a refresh included. ``upd_window_a`` therefore counts the window from the cycle after the one in which the request can be taken, and lengthens it by the rest of a REFPB or REFAB in progress in that first cycle or issued in it.

An idle read would lose its fast-path ACT to any refresh issued in the few cycles before it, because tPBR2ACT applies to every other bank. The top level therefore tells every channel of an AR handshake at any port in its cycle, and, a cycle later, the channel that the first piece maps to, which keeps the indication while the piece waits at the arbiter. While it is present and the channel is idle, the refresh engine withholds a request that is not urgent from the scheduler, for at most 6 cycles in a row. The address map is too slow to reach the maintenance grant in the handshake cycle, so the channel's own indication is registered and only the handshake itself, a few gates from the AXI inputs, is used in that cycle.

Inline ECC codec
----------------

The codec is used only with inline ECC. The decoder sits in the decode stage of the read side and the encoder in the encode stage of the write side (ECC read side and ECC write side, below). ``ydm_ecc_enc`` computes the eight check bytes of a piece and ``ydm_ecc_dec`` checks and corrects one 256-bit beat of four words. Both take the H matrix from ``ydm_ecc_pkg``, where it is written out as a table of 64 columns. Check bit r of a word is the XOR of the 26 data bits whose column has bit r set. The poison bit of the encoder and the stored check bit of the decoder enter the same tree, so every check and syndrome bit is a tree of 27 inputs and five levels of two-input XOR. The tree is built from the covered bits listed in ``ECC_TAPS``, because a tree over the masked 64-bit word keeps six levels after its constant inputs are removed. Mapped by Yosys without ABC, the longest decoder path runs through 25 simple gates from a data bit to the result flops (syndrome, column compare, status).

The encoder inverts the low seven bits of the check byte of a word whose poison input is set. The stored check byte of a poisoned word is then the encoded byte XOR ``8'h7F``, and that word decodes as uncorrectable whatever its data, also with one more flipped bit. ``REGISTERED`` selects where the check bytes appear. With 1 (the default) they are registered and follow the data by one cycle, which is the encode stage after insertion stage 2 and in the merge step. With 0 the encoder is only the XOR trees and the enclosing stage registers their result.

The decoder forms the syndrome of each word, compares it with the 64 data columns and the eight check columns, flips the matching data bit and registers data, per-word results and beat flags in one stage. With ``enable_i`` low the stage is bypassed through a 2:1 multiplexer, so read data reaches the return buffer in the same cycle as without the codec, with every result clean and both flags low. The enable is static and must not fall while a beat is in the stage (``off_empty_a``). Note that the bypass keeps one multiplexer level on the read data path when ECC is off.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Status
     - Data out
   * - zero
     - ``ECC_CLEAN``
     - as stored
   * - equal to the column of data bit d
     - ``ECC_CORRECTED_DATA``
     - bit d inverted
   * - one bit set (a check bit)
     - ``ECC_CORRECTED_CHECK``
     - as stored
   * - any other value, including ``8'h7F`` of a poisoned word
     - ``ECC_UNCORRECTABLE``
     - as stored

Every column has odd weight, so two flipped bits give an even syndrome that is never zero and never a column. The poison syndrome ``8'h7F`` has odd weight too, and no column equals it, so a poisoned word with one more flipped bit, data or check, has an even syndrome that is not zero and decodes as uncorrectable.

.. list-table::
   :header-rows: 1

   * - Decoder port
     - Meaning
   * - ``enable_i``
     - Static ``ECC_EN``. Low bypasses the stage
   * - ``valid_i``, ``tag_i``, ``data_i``, ``check_i``
     - Beat from the PHY, a tag of type ``tag_t`` that follows it, its four words and their check bytes (byte i for word i)
   * - ``valid_o``, ``tag_o``, ``data_o``
     - The beat one cycle later with ECC on, corrected
   * - ``result_o``
     - Status and syndrome of each word (``ecc_result_t``)
   * - ``corrected_o``, ``uncorrectable_o``
     - Some word of the beat was corrected, or is uncorrectable

ECC cache
---------

``ydm_ecc_cache`` keeps the check pieces of up to 16 ECC groups of one channel, fully associative. A line has a valid bit, a tag (``ecc_group_t``: bank, row and column bits 5:3), a pin count and the 64 check bytes of the group. The channel instantiates it inside ``ydm_ecc_read`` (ECC read side, below), and insertion stage 2 of the queues instantiates ``ydm_ecc_cache_window``.

Insertion stage 1 compares the piece's group with the 16 tags and registers the hit and the line for stage 2. A check RD retags a line at the end of its cycle, so the lookup misses the check RDs of its own cycle and of the stage 2 cycle. The queue entries follow the broadcasts from the cycle after stage 2, and stage 2 corrects its registered result with ``ydm_ecc_cache_window``. It applies the allocation of the previous cycle (``alloc_prev_o``) and then that of the current cycle (``alloc_o``). An allocation of the piece's group gives a hit on the new line, and an allocation of the piece's line to another group drops the hit. A check RD retags exactly one line, so the result equals a lookup of the tags at the end of the stage 2 cycle.

A check RD on the command slots presents its group. When a line holds the group, the check RD uses that line, so no group is held twice. Otherwise it takes the least recently used line whose pin count is zero and retags it at the end of the cycle. ``alloc_o`` gives the group and the line in the same cycle, and ``evict_o`` marks a line that held another group. The queue then sets check-ready and the line in every read entry of the group, and clears check-ready in every entry that names the evicted line. A check RD or data RD counts as a use of its line and raises its pin count in its issue cycle. The count falls when the RD leaves the head of the PHY interface's in-order FIFO. ``alloc_ready_o`` is high while a line has no pin. It is formed from registers, and the scheduler can register it into its ready vectors, because stage 2 masks every CAS candidate in the cycle after a CAS, and by the next cycle the flag counts that CAS's pin. Every use pins the line and RDs leave the FIFO in issue order, so the least recently used line is pinned only when every line is.

The lines are written and read at the head of the in-order FIFO, in issue order. A check RD's data is written as it arrives, with one enable per 64-bit word (four words a cycle at ratio 16, two at ratio 8, one at ratio 4, or the assembled piece at once). A check WR at the head writes its bytes under its mask into the line that holds its group in that cycle, and nothing when no line does. A data RD reads the 8 check bytes of its piece (line and ``c & 7``), and ``read_data_o`` holds them from the next cycle until the next read. A fill and an update never share a cycle, and a read never names a word written in the same cycle. The pin of a data RD keeps its group in its line until its check bytes have been read, so every check WR issued before the data RD reaches that line first.

The 8,192 bits are stored in 64 ``ydm_ram_1r1w`` instances of 16 x 8, one per check byte, so that a fill writes whole words and an update single bytes in one cycle without a read-modify-write. The RAM wrapper (``ydm_ram_1r1w``) writes ``wdata_i`` to ``waddr_i`` at a rising edge with ``we_i`` high. After an edge with ``re_i`` high it returns the word at ``raddr_i`` from the next cycle, and it holds that word while ``re_i`` is low. A read of a word written at the same edge returns undefined data, and no unit uses it. The wrapper has no write mask. Each instance holds 128 bits, so the wrapper builds it from flops in both builds. The smallest register-file macro (32 x 46) would leave half its rows unused.

A flush (``flush_i``) empties the cache at the start of every initialization. It clears the valid bits and the previous-cycle allocation and keeps the pin counts, so RDs in flight still write their lines and retire.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``flush_i``
     - in
     - Empty the cache. No RD may issue in the same cycle.
   * - ``lookup_group_i``
     - in
     - Group of the piece in insertion stage 1
   * - ``lookup_hit_o``, ``lookup_line_o``
     - out
     - A line holds the group, and which line (combinational)
   * - ``alloc_ready_o``
     - out
     - At least one line has no pin (registered state)
   * - ``check_rd_i``, ``check_rd_group_i``
     - in
     - A check RD issues on the slots, and its group
   * - ``data_rd_i``, ``data_rd_group_i``, ``data_rd_line_i``
     - in
     - A data RD issues, its group (checked against the line by an assertion) and its line
   * - ``alloc_o``
     - out
     - ``ecc_alloc_t`` of the check RD of this cycle: valid, group and line (combinational)
   * - ``alloc_prev_o``
     - out
     - ``alloc_o`` of the previous cycle
   * - ``evict_o``, ``evict_line_o``
     - out
     - The check RD of this cycle took a line that held another group
   * - ``retire_i``, ``retire_line_i``
     - in
     - A check RD or data RD leaves the FIFO head, and its line
   * - ``fill_i``, ``fill_line_i``, ``fill_word_en_i``, ``fill_data_i``
     - in
     - Check RD data at the FIFO head. Word ``w`` of the line is taken from bits ``64w + 63`` to ``64w`` of ``fill_data_i`` when its enable is set.
   * - ``update_i``, ``update_group_i``, ``update_mask_i``, ``update_data_i``
     - in
     - Check WR at the FIFO head, byte ``k`` of the check piece in bits ``8k + 7`` to ``8k``
   * - ``read_i``, ``read_line_i``, ``read_word_i``
     - in
     - Data RD at the FIFO head reads check word ``c & 7`` of its line
   * - ``read_data_o``
     - out
     - The 8 check bytes of the last read, from the cycle after it

At most one RD issues per cycle. ``MAX_READS`` (64, the depth of the in-order FIFO) sets the width of the pin counts. The tag compares, the victim choice and ``alloc_o`` are combinational from the command slot register and the cache's own registers. The victim is the oldest unpinned line of a 16-entry age matrix. Assertions check that no group is held by two lines, that a hit names a valid line, that a new allocation takes an unpinned line and that pin counts never underflow or pass ``MAX_READS``.

Read queue and check RDs
------------------------

With ``ECC_EN`` set, every read entry holds four more fields: check-ready, its cache line, a flag that it has issued a check RD of its own, and the words it needs (word ``i`` when any byte ``8i`` to ``8i + 7`` of its byte-need mask is set). Insertion stage 1 of ``ydm_txq_ins`` sends the piece's group to the cache beside the queue CAMs, from the registered grant, and registers the hit and the line. Stage 2 resolves them through ``ydm_ecc_cache_window`` and writes them into the new entry. From the next cycle the entry follows the broadcasts of ``ydm_txq_rd``. A check RD on the slots sets check-ready and the new line in every read of its group, and the line it takes from another group clears check-ready in every read that names that line. A queued read therefore has check-ready exactly when its group holds a line, and then names it (``ecc_line_held_a`` in the channel).

A read without check-ready is ready only while the cache has an unpinned line (``alloc_ready_o``), and this is folded into ``rd_ready_o``, so the mode, batch, row and progress rules treat the check RD as an ordinary CAS of the entry. Stage 2 of the scheduler decides the kind of RD from the picked entry's current check-ready bit, not from the stage 1 copy. The check RD goes to column ``{3'b111, c[5:3]}`` of the same bank and row, and its entry stays queued. A data RD carries the entry's line, its needed words and the hit flag (no check RD of its own), and frees the entry. ``rd_pick_valid_o`` is raised for both kinds and ``rd_pick_check_o`` marks a check RD, so the queue frees an entry, counts it and clears WAR bits only on a data RD.

Stage 2 masks every CAS candidate in the cycle after a CAS, so no read is picked while a RD is on the slots (``rd_pick_after_broadcast_a``). The entry bits that stage 2 reads then already hold the broadcast of every check RD issued, and the cache's pin counts already hold every RD issued, so a picked read of a group just fetched issues its data RD and ``alloc_ready_o`` needs no correction for a check RD on the slots. Three signals are added to the paths of stage 2. The free-line flag enters each read's ready bit, beside the other candidate terms. The check-ready bit, the line and the needed words are selected by the pick's one-hot vector, beside the address. A 2:1 multiplexer on the column follows the pick.

ECC read side
-------------

With ``ECC_EN`` set, every RD is either a data RD or a check RD, and every WR is either a data WR or a check WR. The scheduler marks each CAS on its slot with an ``ecc_slot_t``: the check flag, the fill flag, the cache-hit flag of a data RD, the cache line of a data RD and the words that the read or fill needs. ``ydm_ecc_read`` holds the ECC cache and, for a check RD, replaces the line with the one that the cache allocates in the issue cycle. A check WR presents its payload (``ecc_wr_t``: 64 check bytes and a byte enable) in its issue cycle. With ``ECC_EN`` clear, every ECC field pushed into the PHY interface's FIFOs is zero and nothing is pushed for a WR, so the FIFO, the read data and its timing are those of a controller without inline ECC.

The in-order FIFO of the PHY interface (``PHY_ORDER_DEPTH``, 64 entries) records for every RD and MRR the owner, the MRR flag, the data RD and check RD flags, the fill flag, the cache line, the needed words and the channel-local address, and for every check WR an entry with the check WR flag and the address of its check piece. The payload of a check WR does not go into this FIFO. It goes into a separate FIFO of 8 entries, popped together with its entry, because 64 payloads of 576 bits would cost about 37 kbit per channel, and only the check WRs issued while an earlier RD is still in flight wait there. ``ecc_wr_ready_o`` is high while at least two of its entries are free, which covers a check WR registered into the slots in the cycle that reads the flag and one issued from the slots in that cycle. The scheduler must not issue a check WR while it is low.

The cache is driven at the head of the FIFO, in issue order.

.. list-table::
   :header-rows: 1

   * - Entry at the head
     - Cycle
     - Action on the cache
   * - check RD
     - last cycle of its read data
     - The assembled piece fills its line, all eight words, and the line's pin is released
   * - data RD
     - first cycle of its read data
     - Check word ``c & 7`` of its line is read, and is held from the next cycle
   * - data RD
     - last cycle of its read data
     - The pin of its line is released
   * - check WR
     - the cycle it reaches the head
     - Its enabled bytes are written into the line that holds its group, if any, and the entry and its payload leave the FIFOs

Every piece lasts at least two cycles on the data bus, so the check bytes of a data RD are present by its last cycle of read data. A check WR leaves the head in one cycle, and the write-to-read turnaround always leaves at least that cycle free of read data between the RD before it and the RD after it. An assertion checks that no read data arrives while a check WR is at the head.

The decode stage (``ydm_ecc_read_check``) takes the assembled piece in the cycle of its last read data, decodes its eight words against the eight check bytes with two beat decoders (``ydm_ecc_dec``), and registers the result, so the return buffer write and the cut-through see the line one cycle later than with ECC off. With ECC off both decoders are bypassed combinationally and add no cycle. Corrected data goes on to the return line. A needed word that decodes as uncorrectable (the poison pattern included) sets the error bit of the line, ``rb_fill_error_o`` of the channel, which travels with the fill owner to the ports. The owner port's tag table raises that tag's response to ``SLVERR``, the same field that carries ``DECERR`` for an out-of-range piece, so the R sequencer sends ``SLVERR`` on every beat of the piece, read out or cut through. A check RD's data goes to the cache only and never to a return line. MRR data is not decoded.

The decode stage also forms the channel's error events in the cycle of the return line: the numbers of needed words corrected and uncorrectable, and a log request with the piece address, the first word in error (the lowest uncorrectable word, otherwise the lowest corrected word), its syndrome, its class and the fill flag. Together with the issue events (check RD, data RD with the cache-hit flag, check WR) they form ``ecc_event_t``. ``ydm_ecc_counters`` registers the events and keeps the five live counters, which follow SNAPSHOT and COUNTER_CLEAR as ``ydm_counters`` does. The register block keeps the first-error log of every channel and sets ``IRQ_STATUS.ECC_UNCORRECTABLE`` from the channels' uncorrectable events.

ECC write side
--------------

With ``ECC_EN`` set, the pick of a write entry issues its data WR, and the entry stays queued with its check-pending bit set. Its next pick issues the check WR of its group, at column ``{3'b111, col[5:3]}`` of the same bank and row, and frees every entry that the check WR carries. The queue shows the two states as one entry to the scheduler, so the batch, mode, row and progress rules count a check WR as an ordinary WR of that entry. ``wr_check_o`` tells the scheduler which CAS the entry issues, and ``ydm_sched_issue`` sets the column and the check flag of the ECC slot.

Each write entry has a row of the group matrix, which marks the other entries of its ECC group (bank, row and column bits 5:3). Insertion stage 1 compares the group beside the address CAM, and stage 2 adds the piece ahead of it, as it does for the address. A new entry writes its own row and its column in every other row, so a freed entry leaves no stale bit once its slot is reused.

The check WR carries its gather vector: the picked entry and every check-pending entry of its group, less any entry that insertion stage 2 pins or holds in the same cycle (DR25). Such an entry stays check-pending and is carried by a later check WR. An entry that is carried while forwards still copy from it keeps its slot until its pin count falls to zero. The slot is not handed out and stays in ``wr_count_o`` until then, so the forward engine reads the write's data and poison bits unchanged, and ``WRQ_EMPTY`` rises only after the copy. The gather vector clears the valid bits at the end of the pick cycle and is registered. The registered vector frees the slots one cycle later, releases the reads held on the carried writes and clears the chains on them, and the count drops for the carried entries other than the picked one only then, so ``wr_count_o`` may exceed the valid entries for one cycle. A write whose data WR has issued takes no merge. A check-pending entry is not ready while ``ecc_wr_ready_o`` of the PHY interface is low, and while another entry of its group is ready for its data WR, unless the entry or a check-pending entry of its group is urgent (DR27). That wait bit is registered from the queue state, so it follows the urgency with one cycle of delay. A fill-pending bit per entry (clear until fills are built) makes an entry not ready.

``ydm_ecc_wcheck`` holds, per write slot, eight check bytes, eight word-written bits and eight poison bits. The encode stage (``ydm_ecc_enc``, registered) takes the staging line as the write data buffer writes it in insertion stage 2 and writes the check bytes of the words that the piece writes whole one cycle later. A new entry replaces the written bits, and a merge adds its whole words to them. An entry can issue its data WR two cycles after insertion stage 2 at the earliest and be carried by a check WR only after that, so its check bytes are in place in time (``gathered_encoded_a``).

In the cycle that the check WR is on the slots, the registered gather vector selects one entry per 8-byte lane, at lane ``col[2:0]`` of the entry (``one_write_per_lane_a``). The lane carries the entry's check bytes, with ``8'h7F`` XORed into a poisoned word, and the enable of its written words. While ``ECC_INJECT.ARM`` names the channel and the channel's ``INIT_DONE`` is set, the injection inverts ``BIT_A``, and ``BIT_B`` with ``TWO_BITS``, in every enabled byte, and ``inject_done_o`` tells the register block to clear ``ARM``. The zero fill runs before ``INIT_DONE`` rises, so its check WRs are never corrupted. The payload goes to the PHY interface's check WR FIFO and, registered, to the write data buffer. The buffer sends it instead of a slot read, with the enables as strobes, and does not read the buffer for a check WR. With ECC on, the buffer widens the strobes of a data WR to whole words.

ECC zero fill
-------------

``ydm_ecc_zero`` arms at the coordinator's start of an initialization when ``ECC_EN`` is set and ``INIT_ROWS`` is not zero, and takes the number of rows then, limited to 2^18. Once the channel's sequencer is no longer busy it presents one write piece per cycle to the port arbiter. The arbiter grants it whenever the write queue has room and registers it as a write with a full mask, port 0 and QoS 0. The channel registers the grant beside the arbiter's, and the write data buffer takes a zero line with every strobe set instead of a port's staging line in insertion stage 2. The piece then follows the ordinary write path, so the encode stage, the check-pending state and the check WR treat it as any other full write. It takes no port quota and no port is told of it, so no B response is sent.

The order runs the column bits 2:0 fastest, then the bank group, the bank, the column bits 5:3 and the row. The eight pieces of a group therefore arrive back to back and share one check WR, and neighbouring groups lie in different bank groups and banks, so up to six groups (three in the small build) are written in parallel. The data bus carries nine CASes per group. A fill of two rows on the small build at point 0 issued its 1,792 data WRs and 224 check WRs in 4,202 cycles, 35 refreshes included.

While the fill runs, the channel blocks the port streams at its arbiter, keeps the sequencer's idle timers from starting a power-down, and reports itself busy to the coordinator, so ``STATUS.CFG_STATE`` falls only after every channel's fill. ``CHAN_STATUS.INIT_DONE`` is the sequencer's flag with the fill's busy flag cleared, and the refresh engine and the PHY update arbiter see the sequencer's own flags, so refresh runs and updates are granted during the fill. The check WR injection is allowed only while ``INIT_DONE`` is set, which keeps it off the fill's check WRs. After the last grant the fill waits two cycles for the pieces still in insertion, because the write queue counts an entry only after stage 2, and ends when the write queue is empty. With ECC on an entry leaves the queue only when its check WR issues, so ``INIT_DONE`` rises a few cycles after the last check WR.

The arbiter loads its grant register from the fill's piece through one 2:1 multiplexer behind the port winner's, which adds one multiplexer level to the grant path into insertion stage 1. With ``ECC_EN`` clear the fill never arms, and every added gate holds its ECC-off value.

ECC partial words
-----------------

A write piece that writes some but not all bytes of a word needs the old bytes of that word. With ``ECC_EN`` set, the port arbiter finds such a piece from its stream head mask, beside the channel compare, and makes it eligible only while the return buffer offers a reserve line and the read queue has room. The grant takes the offered reserve line and registers it in the line field of the insertion request, together with a fill flag and the bytes that the fill reads (the bytes that the partly written words leave). The queues compare those bytes in place of the mask in insertion stage 1, so a fill is forwarded or held exactly as a read with that need would be.

The reserve is the top ``FILL_LINES`` lines of the return buffer (one line when ``FILL_LINES`` is 0). Port reads are offered lines below it, and the reserve has its own offer register, picked again in every cycle from its free lines. The reserve is registered from the static settings, so it changes only in the configuration state, when every line is free.

Insertion stage 2 makes the fill and the write in one cycle. The fill takes the first of two sequence numbers and the write the second. A fill that is not forwarded becomes a read entry with its fill flag set, and its owner carries the reserve line and, in the tag field, the write's slot, because a fill returns nothing to a port. The write is marked fill-pending, which keeps it unready and serves no forward. It is also marked partial for as long as it is queued, so it takes no merge before or after its fill, and a full write to its piece chains behind it. A fill's data RD carries the fill flag in its ``ecc_slot_t`` and its needed words are the partly written words, so the decode stage counts, logs and reports exactly those words.

The return buffer sends a fill of a reserve line to the merge step instead of the ports, with the words that are poisoned: the uncorrectable needed words of a data RD, or, for a forward, the poison bits of the source slot that the fill needs. A data RD carries its fill flag in its entry of the in-order FIFO, and the decode stage carries the flag beside the owner, so a read fill goes to the merge step by that bit and never by a lookup of its line. A forward fill looks its line up in the reserve, from the forward engine's registers. An assertion checks that the bit of every read fill matches the reserve. ``ydm_ecc_merge`` queues completed fills in order in a 16-entry FIFO, which cannot overflow because each fill holds its own reserve line. A merge moves through three stages, and a new merge can enter the first stage in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Action
   * - read
     - The head of the FIFO requests the write data buffer's read port for its slot and the return buffer's read port for its line, both in the same cycle. The slot read is granted in a cycle without a write fetch, ahead of forward copies. The line read is granted in a cycle that port read-out leaves free or, after one cycle of waiting, ahead of it, and it frees the line. The head leaves in the cycle of its later grant. Each buffer's data is on its output only in the cycle after the grant, so it is also registered for a head whose other read is granted later.
   * - merge and encode
     - The line's bytes fill the unwritten bytes of the partly written words, whose strobes are then all set. The merged piece and the check bytes of the merged words are registered.
   * - write back
     - The slot is written through the write data buffer's write port. The check byte store takes the check bytes of the merged words and their poison, and the write's fill-pending mark is cleared.

The write back comes two cycles after the head's last grant, as an insertion write comes two cycles after its arbiter grant. The merge step therefore holds the channel arbiter closed (``hole_o``) in every cycle in which the FIFO is not empty, and the write port is always free for a write back (``write_never_waits_a``). The zero fill's grants bypass that block, which is safe because no fill is merged before initialization ends (``merge_zero_apart_a`` in ``ydm_channel``). Each read of the head waits at most one cycle: write fetches are at least one piece apart, and the return buffer gives its port to a merge that has waited one cycle. So the head leaves within two cycles of reaching the front, and a merge ends two cycles after that.

A head does not read a slot that a merge in the merge or write-back stage is about to write, because the read would miss the merged words. In the channel this never happens, since the slot of a write with a fill is not handed out again before its check WR, which follows its merge. The unit test makes it happen to show the wait.

The merge step keeps a poison bit per word of every slot, cleared by any insertion write to the slot and set by the merge. The forward engine reads the bits of its source slot when it reads the slot, masked with the words that the read or fill needs, and a poisoned word sets the error bit of a port line. The check byte store applies the poison pattern when it builds a check WR, so the merge passes the code of the merged data and the poisoned words apart.

Verification access
-------------------

The top-level consistency check reads the write queue of every channel through these hierarchical names, and nothing else inside the design.

.. list-table::
   :header-rows: 1

   * - Name below ``ydm_top.g_chan[c].u_channel``
     - Type
     - Meaning
   * - ``u_txq.u_wr.wr_valid_q``
     - ``logic [WRQ_DEPTH-1:0]``
     - Write queue entry valid
   * - ``u_txq.u_wr.wr_addr_q``
     - ``dram_addr_t [WRQ_DEPTH-1:0]``
     - Entry address (row, bank group, bank, column)
   * - ``u_txq.u_wr.wr_mask_q``
     - ``logic [WRQ_DEPTH-1:0][63:0]``
     - Entry byte mask, 1 = byte written
   * - ``u_txq.u_wr.wr_seq_q``
     - ``logic [WRQ_DEPTH-1:0][13:0]``
     - Arrival sequence number, modulo 2\ :sup:`14`
   * - ``u_wrdata.u_buffer.g_flops.memory_q``
     - ``logic [575:0] [WRQ_DEPTH]``
     - Write data buffer, indexed by entry. Bits 575:64 hold the data (byte k in bits 64 + 8k + 7 to 64 + 8k), bits 63:0 the strobes.
   * - ``ins_valid``, ``u_txq.u_ins.s2_valid_q``
     - ``logic``
     - A piece is in insertion stage 1 or 2. The queue contents are complete only while both are low.

The data slot of a write is its entry index. A merge keeps the entry's sequence number and position. Sequence numbers order the entries exactly while the queued entries span fewer than 8,192 arrivals, which the age cap guarantees.
