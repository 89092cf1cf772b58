"""Refresh engine testbench: scheduler, bank and PHY models around ydm_refresh.

The reference model below follows the written rules of the refresh engine
(credit every derated tREFIpb, debt limits, rounds, per-bank deadlines,
fallback, self-refresh hold). Expected values never come from the design.
"""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from model.refresh_debt import refresh_due_wait, refresh_interval, urgent_lead
from model.timing import load_timing_sets

NUM_BANKS = 16

CMD_NOP, CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB = range(8)
CMD_MRW, CMD_MRR, CMD_MPC, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX = range(8, 15)
PWR_ACTIVE, PWR_PD, PWR_SR = 0, 1, 2
REFRESH_CMDS = (CMD_PRE, CMD_PREA, CMD_REFPB, CMD_REFAB)

# unit test timing, in controller cycles
T_REFI = 640
T_RFCPB = 20
T_RFCAB = 40
T_RP = 4
T_RPAB = 6
T_RAS = 4
T_PBR2PBR = 6
# ACT and REFPB spacing, tFAW for four of them
T_RRD = 2
T_FAW = 10
PIECE_CYCLES = 2
# cycles after reset until the urgent lead has been computed
LEAD_SETTLE = 24
READ_LATENCY = 6
# cycles a refresh below the limit may be held for a read on its way in
READ_HOLD_MAX = 6
# cycles allowed to bring the debt back under the limit after a hold
RECOVERY_BASE = 160
RECOVERY_PER_REFRESH = 40
SEQ_TABLE_WORDS = 64
WATCHDOG = 100000


class Config:
    def __init__(self, **kw):
        self.enable = 1
        self.per_bank = 1
        self.postpone = 8
        self.pullin = 4
        self.fallback = 0
        self.temp_enable = 1
        self.temp_interval = 900
        self.temp_mr_addr = 0x04
        self.temp_mask = 0x1C
        self.temp_shift = 2
        self.derate = [0, 0, 0, 0, 1, 1, 1, 1]
        self.cal_enable = 1
        self.cal_interval = 1500
        self.cal_entry = 37
        self.cal_opcode = 0x4F
        self.cal_mr_addr = 0x0B
        self.t_pbr2pbr = T_PBR2PBR
        self.t_rfcab = T_RFCAB
        self.t_wr = 0
        self.wl = 0
        self.__dict__.update(kw)

    @property
    def deadline(self):
        return self.postpone + NUM_BANKS

    def per_bank_keeps_up(self, shift):
        """The specification's per-bank constraint, 8 tPBR2PBR <= 7 tREFIpb."""
        return 8 * self.t_pbr2pbr <= 7 * ((T_REFI >> 4) >> shift)

    def close_wait(self):
        """The specification's A, with tRTP of 0 and two cycles a piece."""
        return max(T_RAS, self.wl + PIECE_CYCLES + self.t_wr)

    def refresh_wait(self):
        """The specification's D_ref. tWTR_L, tMRD and tRTW are 0 in this testbench."""
        maintenance = self.wl + PIECE_CYCLES + 24
        return (self.close_wait() + max(T_RP + self.t_pbr2pbr, T_RPAB + self.t_rfcab)
                + 2 * maintenance + 8)

    def refresh_hold(self):
        """The close and spacing part of D_ref, which a refresh can meet from its request."""
        return self.close_wait() + max(T_RP + self.t_pbr2pbr, T_RPAB) + 8

    def refresh_step(self):
        """The specification's T of per-bank refresh: spacing of further urgent REFPBs."""
        return max(self.t_pbr2pbr, self.close_wait() + T_RP + 8)

    def urgent_from(self, shift):
        """Debt from which a refresh is urgent: the postpone limit less ceil(D_ref / R_hot)
        credits, R_hot taken at the largest derating table entry or the shift in force."""
        hot = max([shift] + (list(self.derate) if self.temp_enable else []))
        interval = (T_REFI >> 4) >> hot
        lead = 63 if interval == 0 else min(-(-self.refresh_wait() // interval), 63)
        return max(self.postpone - lead, 1)

    def refab_repays_faster(self):
        """All-bank repayment of an excess, when it pays faster and the fallback is enabled."""
        return self.t_rfcab < 16 * self.t_pbr2pbr and self.fallback != 0


class Model:
    """Debt, credit timer, rounds and per-bank age of the refresh engine."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.debt = 0
        self.interval = 0
        self.period_last = 4095
        self.shift = 0
        self.age = [0] * NUM_BANKS
        self.excused = [0] * NUM_BANKS
        self.round = [False] * NUM_BANKS
        self.limit_cycles = 0
        self.fallback = False
        self.power_prev = PWR_ACTIVE
        self.ticks = 0
        self.initialized = True

    def refi_pb(self):
        return (T_REFI >> 4) >> self.shift

    def step(self, slot_cmds, power, excused_now):
        """Advance one cycle: slot_cmds are this cycle's commands."""
        cfg = self.cfg
        refpb = [bank for cmd, bank in slot_cmds if cmd == CMD_REFPB]
        refab = sum(1 for cmd, _ in slot_cmds if cmd == CMD_REFAB)

        accrue = cfg.enable and self.initialized and power != PWR_SR
        tick = accrue and self.interval >= self.period_last
        if accrue:
            self.interval = 0 if tick else self.interval + 1
        value = self.refi_pb()
        self.period_last = max(value, 1) - 1

        # fallback bookkeeping uses the debt held during this cycle
        at_limit = cfg.enable and self.debt >= cfg.postpone
        fallback_due = cfg.fallback and self.limit_cycles >= cfg.fallback
        sr_exit = self.power_prev == PWR_SR and power != PWR_SR
        if not at_limit or refab:
            self.limit_cycles = 0
        else:
            self.limit_cycles = min(self.limit_cycles + 1, 0xFFFF)
        if not cfg.enable or refab:
            self.fallback = False
        elif fallback_due or sr_exit:
            self.fallback = True

        # A REFPB pays down to minus the pull-in limit and a REFAB down to minus 15 (the
        # pull-in limit is at most 15). A payment beyond its floor is dropped.
        accrued = self.debt + int(tick)
        debt = accrued - len(refpb) - 16 * refab
        floor = -max(cfg.pullin, 15) if refab else -cfg.pullin
        if (refpb or refab) and debt < floor:
            debt = min(accrued, floor)
        debt = min(debt, 255)
        if sr_exit and debt < 0:
            debt = 0
        if not cfg.enable or not self.initialized:
            debt = 0
        self.debt = debt
        self.ticks += int(tick)

        for bank in range(NUM_BANKS):
            if refab or bank in refpb or not cfg.enable:
                self.age[bank] = 0
                self.excused[bank] = 0
            elif tick:
                self.age[bank] = min(self.age[bank] + 1, 127)
                if excused_now:
                    self.excused[bank] += 1
        # a REFAB refreshes every bank and leaves the round as it was
        for bank in refpb:
            self.round[bank] = True
        if all(self.round):
            self.round = [False] * NUM_BANKS
        self.power_prev = power
        return tick


class Banks:
    """Bank state as the timing engine would report it, plus legality checks."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.open = [False] * NUM_BANKS
        self.act_at = [0] * NUM_BANKS
        self.act_ok_at = [0] * NUM_BANKS
        self.rfc_end = [-1] * NUM_BANKS
        self.last_refpb = -100
        self.activates = [-100] * 4
        self.activate_spacing = False

    def activate_ok(self, now):
        """tRRD and tFAW, which the timing engine applies to ACT and REFPB alike, where a
        test asks for them."""
        if not self.activate_spacing:
            return True
        return now - self.activates[-1] >= T_RRD and now - self.activates[0] >= T_FAW

    def in_refresh(self, bank, now):
        # a refresh issued in cycle a allows the next command to its bank from a + tRFC
        return now < self.rfc_end[bank]

    def legal(self, cmd, bank, now):
        if cmd == CMD_REFPB:
            return (not self.open[bank] and now >= self.act_ok_at[bank]
                    and not self.in_refresh(bank, now) and self.activate_ok(now)
                    and now - self.last_refpb >= self.cfg.t_pbr2pbr)
        if cmd == CMD_PRE:
            # a precharge of a closed bank is allowed and has no effect
            return not self.open[bank] or now - self.act_at[bank] >= T_RAS
        if cmd == CMD_PREA:
            return all(now - self.act_at[b] >= T_RAS for b in range(NUM_BANKS) if self.open[b])
        if cmd == CMD_REFAB:
            return (not any(self.open) and all(now >= t for t in self.act_ok_at)
                    and not any(self.in_refresh(b, now) for b in range(NUM_BANKS)))
        if cmd == CMD_ACT:
            return (not self.open[bank] and now >= self.act_ok_at[bank]
                    and not self.in_refresh(bank, now) and self.activate_ok(now))
        return True

    def apply(self, cmd, bank, now):
        assert self.legal(cmd, bank, now), f"cycle {now}: illegal command {cmd} to bank {bank}"
        if cmd in (CMD_ACT, CMD_REFPB):
            self.activates = self.activates[1:] + [now]
        if cmd == CMD_ACT:
            self.open[bank] = True
            self.act_at[bank] = now
        elif cmd == CMD_PRE:
            self.open[bank] = False
            self.act_ok_at[bank] = max(self.act_ok_at[bank], now + T_RP)
        elif cmd == CMD_PREA:
            for b in range(NUM_BANKS):
                if self.open[b]:
                    self.open[b] = False
                    self.act_ok_at[b] = now + T_RPAB
        elif cmd == CMD_REFPB:
            self.rfc_end[bank] = now + T_RFCPB
            self.last_refpb = now
        elif cmd == CMD_REFAB:
            for b in range(NUM_BANKS):
                self.rfc_end[b] = now + self.cfg.t_rfcab


def table_word(op, cmd, mr_addr, mr_data, wait):
    return (op << 28) | (cmd << 24) | (mr_addr << 16) | (mr_data << 8) | wait


class Bench:
    def __init__(self, dut, cfg, seed):
        self.dut = dut
        self.cfg = cfg
        self.rng = random.Random(seed)
        self.model = Model(cfg)
        self.banks = Banks(cfg)
        self.now = 0
        self.pending = []          # (cmd, bank, source) for the next cycle's slots
        self.mrr_returns = {}      # cycle -> (data, is_temperature)
        self.hits = [False] * NUM_BANKS
        self.power = PWR_ACTIVE
        self.init_done = True
        self.seq_busy = False
        self.stall = False
        self.chan_idle = True
        self.read_near = False
        self.near_driven = False
        self.idle_driven = True
        self.near_run = 0
        self.traffic = "idle"
        self.prev_chan_idle = True
        self.prev_allowed = True
        self.prev_power = PWR_ACTIVE
        self.held_bank = None
        self.stats = {"refpb": 0, "refab": 0, "mrr": 0, "mpc": 0, "urgent": 0, "forced": 0,
                      "temp_skipped": 0, "seq_skipped": 0,
                      "pullin": 0, "max_age": 0, "max_debt": 0, "fallback": 0, "seq_refab": 0,
                      "held": 0, "near_grants": 0, "repay_refab": 0, "below_limit": 0}
        self.expect_refab = False
        self.max_age_excess = 0
        self.debt_relax = 0
        self.due_only = False
        self.hold_traffic = False
        self.shift_history = [0] * 4
        self.over_since_refab = False
        self.slot_log = []
        self.due_log = []
        self.prev_due = 0
        self.prev_over = False
        self.stalls = []
        self.pd_excess = False
        self.late = False
        self.late_holding = False
        self.first_of_episode = False
        self.episode = None
        self.episode_debt = 0
        self.rise = {}
        self.refresh_due_by = None
        self.last_tick = 0
        self.prev_urgent_zone = False
        self.late_stats = {"held": 0, "longest": 0}
        self.deadline_slack = [None] * NUM_BANKS
        self.act_block = 0
        self.act_rate = None
        # refreshes of every bank, a REFAB counting for each, and the allowance P of the
        # keep-up rule when a test checks it
        self.refreshes = [0] * NUM_BANKS
        self.keep_up_allowance = None
        self.keep_up_worst = None
        # MRR value of the device's temperature register, random when None
        self.device_temp = None
        # per-bank blocking checked against all-bank refresh being wanted
        self.check_block = False
        self.repay_seen = [False] * 3
        self.block_checks = 0

    # ---- setup ----
    def configure(self):
        dut, cfg = self.dut, self.cfg
        dut.enable_i.value = cfg.enable
        dut.per_bank_i.value = cfg.per_bank
        dut.postpone_limit_i.value = cfg.postpone
        dut.pullin_limit_i.value = cfg.pullin
        dut.fallback_cycles_i.value = cfg.fallback
        dut.temp_enable_i.value = cfg.temp_enable
        dut.temp_interval_i.value = cfg.temp_interval
        dut.temp_mr_addr_i.value = cfg.temp_mr_addr
        dut.temp_mask_i.value = cfg.temp_mask
        dut.temp_shift_i.value = cfg.temp_shift
        dut.derate_i.value = sum(v << (3 * i) for i, v in enumerate(cfg.derate))
        dut.cal_enable_i.value = cfg.cal_enable
        dut.cal_interval_i.value = cfg.cal_interval
        dut.cal_seq_entry_i.value = cfg.cal_entry
        table = 0
        for index in range(SEQ_TABLE_WORDS):
            word = self.rng.getrandbits(32)
            if index == cfg.cal_entry:
                word = table_word(0, CMD_MPC, cfg.cal_mr_addr, cfg.cal_opcode, 3)
            table |= word << (32 * index)
        dut.seq_table_i.value = table
        dut.t_refi_i.value = T_REFI
        dut.t_rfcpb_i.value = T_RFCPB
        dut.t_rfcab_i.value = cfg.t_rfcab
        dut.t_pbr2pbr_i.value = cfg.t_pbr2pbr
        dut.t_ras_i.value = T_RAS
        dut.t_rp_i.value = T_RP
        dut.t_rpab_i.value = T_RPAB
        dut.t_wr_i.value = cfg.t_wr
        dut.wl_i.value = cfg.wl
        for name in ("t_rtp_i", "t_wtr_l_i", "t_mrd_i", "t_rtw_i", "ratio_i"):
            getattr(dut, name).value = 0
        dut.t_rrd_i.value = T_RRD
        dut.t_faw_i.value = T_FAW
        dut.due_only_i.value = 0
        self.drive_slots([])
        dut.hit_pending_i.value = 0
        dut.bank_open_i.value = 0
        dut.chan_idle_i.value = 1
        dut.read_near_i.value = 0
        dut.init_done_i.value = int(self.init_done)
        dut.power_i.value = PWR_ACTIVE
        dut.seq_busy_i.value = 0
        dut.pd_wait_i.value = 0
        dut.mrr_valid_i.value = 0
        dut.mrr_data_i.value = 0
        dut.maint_gnt_i.value = 0

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start(start_high=False))
        self.configure()
        dut.rst_ni.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        # the cycle between reset release and the first sampled edge
        self.model.initialized = self.init_done
        self.model.step([], PWR_ACTIVE, False)

    def drive_slots(self, cmds):
        valid = cmd_bits = bank_bits = 0
        for index, (cmd, bank, _) in enumerate(cmds):
            valid |= 1 << index
            cmd_bits |= cmd << (4 * index)
            bank_bits |= bank << (4 * index)
        self.dut.slot_valid_i.value = valid
        self.dut.slot_cmd_i.value = cmd_bits
        self.dut.slot_bank_i.value = bank_bits

    # ---- per cycle ----
    async def cycle(self):
        dut, cfg, model, banks = self.dut, self.cfg, self.model, self.banks
        await RisingEdge(dut.clk_i)
        await Timer(100, unit="ps")
        now = self.now
        assert now < WATCHDOG, "watchdog"

        req = int(dut.maint_req_o.value)
        cmd = int(dut.maint_cmd_o.value)
        bank = int(dut.maint_bank_o.value)
        urgent = int(dut.maint_urgent_o.value)
        block = int(dut.bank_block_o.value)
        self.act_block = int(dut.act_block_o.value)
        debt_o = int(dut.debt_o.value)
        limit_o = int(dut.limit_o.value)
        due_o = int(dut.maint_due_o.value)

        # debt seen at the port is the model debt held during this cycle
        assert debt_o == max(model.debt, 0), \
            f"cycle {now}: debt_o {debt_o}, model {model.debt}"
        debt_rtl = dut.u_dut.u_credit.debt_q.value.to_signed()
        assert debt_rtl == model.debt, f"cycle {now}: debt {debt_rtl}, model {model.debt}"
        at_limit = bool(cfg.enable and model.debt >= cfg.postpone and model.debt > 0)
        assert limit_o == int(at_limit), f"cycle {now}: limit_o {limit_o}, debt {model.debt}"
        if due_o and not self.prev_due:
            self.due_log.append(now)
        self.prev_due = due_o
        # an excess repaid by all-bank refresh keeps every bank blocked
        if self.prev_over and cfg.refab_repays_faster():
            assert block == (1 << NUM_BANKS) - 1, f"cycle {now}: repayment without blocking"
        self.prev_over = cfg.enable and model.debt > cfg.postpone
        if self.prev_over:
            self.over_since_refab = True
        self.shift_history = self.shift_history[1:] + [model.shift]
        self.stats["max_debt"] = max(self.stats["max_debt"], model.debt)
        # after a hold the debt must come back under the limit at the service rate
        if self.debt_relax == 0 and cfg.enable:
            if self.recover_from is not None:
                # the excess of a hold ends once the debt is below the limit again
                if model.debt < cfg.postpone:
                    self.recover_from = None
                else:
                    excess, start = self.recover_from
                    assert now - start <= RECOVERY_BASE + RECOVERY_PER_REFRESH * excess, \
                        f"cycle {now}: debt {model.debt} not repaid after a hold"
            else:
                # a power-down entry and exit may leave one credit above the limit
                if self.pd_excess and model.debt < cfg.postpone:
                    self.pd_excess = False
                slack = 1 if self.pd_excess else 0
                assert model.debt <= cfg.postpone + slack, \
                    f"cycle {now}: debt {model.debt} beyond the postpone limit {cfg.postpone}, " \
                    f"urgent from {cfg.urgent_from(model.shift)}, last {self.slot_log[-4:]}, " \
                    f"refresh due by {self.refresh_due_by} from the credit of {self.episode}"
        elif self.debt_relax == 1:
            self.recover_from = (max(model.debt - cfg.postpone, 0), now + 1)

        # nothing requested while the engine is not allowed to act
        if not self.prev_allowed:
            assert not req, f"cycle {now}: request while a sequence runs or in self-refresh"
        if req and self.prev_power == PWR_PD and self.power == PWR_PD:
            assert urgent or cmd in (CMD_MRR, CMD_MPC), \
                f"cycle {now}: non-urgent request in power-down"

        forced_any = cfg.per_bank and any(a >= cfg.deadline for a in model.age)
        urgent_from = cfg.urgent_from(model.shift)
        urgent_zone = cfg.enable and model.debt >= urgent_from
        # the lead is computed for the first time a few cycles after reset
        settling = now < LEAD_SETTLE
        if req and urgent:
            limit_ok = (urgent_zone or forced_any or model.fallback or settling
                        or self.held_bank is not None)
            assert limit_ok, f"cycle {now}: urgent request at debt {model.debt}, " \
                             f"below {urgent_from}"
            if cmd in (CMD_PRE, CMD_REFPB):
                assert (block >> bank) & 1, f"cycle {now}: urgent bank {bank} not blocked"
                self.held_bank = bank
        # from the threshold on every refresh request is urgent, a cycle after it is reached
        if req and cmd in REFRESH_CMDS and urgent_zone and self.prev_urgent_zone:
            assert urgent, f"cycle {now}: refresh request at debt {model.debt} not urgent, " \
                           f"urgent from {urgent_from}"
        self.prev_urgent_zone = urgent_zone
        self.track_episode(req and urgent and cmd in REFRESH_CMDS)
        if req and cmd in (CMD_PRE, CMD_REFPB):
            assert not banks.in_refresh(bank, now), f"cycle {now}: request for bank {bank} in refresh"
        if model.fallback:
            assert block == (1 << NUM_BANKS) - 1, f"cycle {now}: fallback without blocking every bank"
        if req and not self.prev_req and self.prev_fallback_seen:
            # a due temperature read or calibration may go ahead of the fallback's refresh
            assert cmd in (CMD_PREA, CMD_REFAB, CMD_MRR, CMD_MPC), \
                f"cycle {now}: per-bank request while falling back"
        self.prev_fallback_seen = model.fallback
        self.prev_req = req
        if self.check_block:
            self.check_per_bank_block(block, req, cmd, now)

        # slot commands of this cycle (granted last cycle)
        slot = self.pending
        self.pending = []
        for scmd, sbank, source in slot:
            banks.apply(scmd, sbank, now)
            if scmd == CMD_REFPB:
                self.refreshes[sbank] += 1
            elif scmd == CMD_REFAB:
                self.refreshes = [count + 1 for count in self.refreshes]
            if scmd == CMD_MRR:
                is_temp = source == "maint"
                if is_temp:
                    # data still to come from earlier reads is skipped, a temperature read's too
                    for at, (earlier, earlier_temp) in self.mrr_returns.items():
                        self.stats["temp_skipped" if earlier_temp else "seq_skipped"] += 1
                        self.mrr_returns[at] = (earlier, False)
                data = self.rng.getrandbits(8)
                if is_temp and self.device_temp is not None:
                    data = self.device_temp
                self.mrr_returns[now + READ_LATENCY] = (data, is_temp)
            if source == "maint":
                self.check_maint_slot(scmd, sbank, now)
                self.slot_log.append((now, scmd, sbank, self.model.debt))
            if (source == "maint" and scmd in (CMD_REFPB, CMD_REFAB)
                    and self.episode is not None):
                self.refresh_due_by = now + cfg.refresh_step()
                self.first_of_episode = False
            if scmd == CMD_REFAB:
                self.held_bank = None
            if scmd == CMD_REFPB and self.held_bank == sbank:
                self.held_bank = None

        # read data returning from the phy
        if now in self.mrr_returns:
            data, is_temp = self.mrr_returns.pop(now)
            dut.mrr_valid_i.value = 1
            dut.mrr_data_i.value = data
            if is_temp:
                self.pending_shift = cfg.derate[((data & cfg.temp_mask) >> cfg.temp_shift) & 7]
        else:
            dut.mrr_valid_i.value = 0

        # The read on its way in and the idle channel act on the request in the same cycle, as
        # they would in the channel, so they are driven before the grant is decided.
        dut.read_near_i.value = int(self.read_near)
        dut.chan_idle_i.value = int(self.chan_idle)
        dut.due_only_i.value = int(self.due_only)
        self.near_driven = self.read_near
        self.idle_driven = self.chan_idle
        await Timer(1, unit="ps")
        req = int(dut.maint_req_o.value)
        urgent = int(dut.maint_urgent_o.value)
        self.near_run = self.near_run + 1 if self.near_driven else 0
        if self.near_driven and self.idle_driven and not urgent and self.near_run <= READ_HOLD_MAX:
            assert not (req and cmd != CMD_PRE), \
                f"cycle {now}: refresh command {cmd} offered while a read is on its way in"
        if self.near_driven and int(dut.u_dut.read_hold.value):
            self.stats["held"] += 1

        # scheduler decision for the next cycle's slots
        gnt = 0
        allowed_now = not self.seq_busy and self.power != PWR_SR
        busy_banks = set()
        if req and allowed_now and self.power == PWR_ACTIVE and not self.stall:
            refused = self.refuse_per_bank and cmd in (CMD_PRE, CMD_REFPB)
            refused |= self.refuse_mode_change and cmd in REFRESH_CMDS
            # below the urgent threshold the traffic of a busy channel keeps every slot
            if self.late and not urgent and cmd in REFRESH_CMDS and not self.chan_idle:
                refused = True
            if (self.late and urgent and cmd in (CMD_REFPB, CMD_REFAB)
                    and self.episode is not None):
                # held to the last cycle that the specification allows
                if now + 1 < self.refresh_due_by:
                    refused = True
                    self.late_stats["held"] += 1
                    self.late_holding = True
                elif self.first_of_episode:
                    self.late_stats["longest"] = max(self.late_stats["longest"],
                                                     now + 1 - self.episode)
            if (self.rng.random() < self.grant_rate and not refused
                    and banks.legal(cmd, bank, now + 1)):
                gnt = 1
                self.pending.append((cmd, bank, "maint"))
                if self.near_driven and self.idle_driven and not urgent and cmd != CMD_PRE:
                    self.stats["near_grants"] += 1
                busy_banks.add(bank)
                if cmd in (CMD_PREA, CMD_REFAB):
                    busy_banks.update(range(NUM_BANKS))
                if (not urgent and cmd in REFRESH_CMDS):
                    self.stats["below_limit"] += 1
                    due = model.debt > 0 if cfg.per_bank else model.debt >= 16
                    if not due:
                        assert self.chan_idle or self.prev_chan_idle, \
                            f"cycle {now}: pull-in refresh granted with traffic queued"
                        self.stats["pullin"] += 1
                if urgent:
                    self.stats["urgent"] += 1
            elif (urgent and cmd == CMD_REFPB and banks.open[bank] and (block >> bank) & 1
                  and banks.legal(CMD_PRE, bank, now + 1)):
                # the scheduler closes a bank that an activate opened under the urgent hold
                self.pending.append((CMD_PRE, bank, "close"))
                busy_banks.add(bank)
        dut.maint_gnt_i.value = gnt
        self.traffic_commands(block, busy_banks, now)

        # inputs describing the state after this cycle's slots
        open_bits = sum(1 << b for b in range(NUM_BANKS) if banks.open[b])
        for b in range(NUM_BANKS):
            if not banks.open[b]:
                self.hits[b] = False
        hit_bits = sum(1 << b for b in range(NUM_BANKS) if self.hits[b])
        dut.bank_open_i.value = open_bits
        dut.hit_pending_i.value = hit_bits
        dut.init_done_i.value = int(self.init_done)
        dut.power_i.value = self.power
        dut.seq_busy_i.value = int(self.seq_busy)
        self.drive_slots(slot)
        model.initialized = self.init_done

        # While an excess is repaid the engine refreshes at full rate, in bank order rather
        # than by age, so the banks served last are excused the time it takes.
        excused = (self.seq_busy or self.stall or self.power != PWR_ACTIVE or self.refuse_per_bank
                   or self.refuse_mode_change
                   or model.debt > cfg.postpone or self.late_holding)
        self.late_holding = False
        if model.step([(c, b) for c, b, _ in slot], self.power, excused):
            self.last_tick = now
            self.rise[model.debt] = now
        if self.pending_shift is not None:
            model.shift = self.pending_shift
            self.pending_shift = None
        if self.keep_up_allowance is not None:
            self.check_keep_up(now)

        # Banks that reach their deadline together are refreshed one every T, so a bank
        # met by n of them at its deadline may wait ceil(n * T / R) credit intervals. Ages
        # run together after a REFAB that took the debt below minus the pull-in limit.
        late = [b for b in range(NUM_BANKS) if model.age[b] >= cfg.deadline]
        for b in range(NUM_BANKS):
            if model.age[b] < cfg.deadline:
                self.deadline_slack[b] = None
            elif self.deadline_slack[b] is None:
                self.deadline_slack[b] = max(
                    1, -(-len(late) * cfg.refresh_step() // max(model.refi_pb(), 1)))
        for b in range(NUM_BANKS):
            limit = cfg.deadline + (self.deadline_slack[b] or 1) + model.excused[b]
            if cfg.per_bank and cfg.enable:
                self.max_age_excess = max(self.max_age_excess,
                                          model.age[b] - model.excused[b] - cfg.deadline)
                assert model.age[b] <= limit, \
                    f"cycle {now}: bank {b} unrefreshed for {model.age[b]} tREFIpb (bound {limit})" \
                    f", ages {model.age}, rtl {[int(a) for a in dut.u_dut.u_credit.age_q.value]}" \
                    f", debt {model.debt}, last {self.slot_log[-12:]}"
        self.stats["max_age"] = max(self.stats["max_age"], max(model.age))

        self.prev_allowed = allowed_now
        self.prev_chan_idle = self.chan_idle
        self.prev_power = self.power
        if self.debt_relax:
            self.debt_relax -= 1
        self.now += 1

    def check_keep_up(self, now):
        """After k whole tREFIpb intervals every bank has had at least
        floor((k - 1) / 16) - P refreshes."""
        ticks = self.model.ticks
        needed = (ticks - 1) // NUM_BANKS - self.keep_up_allowance
        fewest = min(self.refreshes)
        margin = fewest - needed
        if self.keep_up_worst is None or margin < self.keep_up_worst:
            self.keep_up_worst = margin
        assert fewest >= needed, \
            f"cycle {now}: bank {self.refreshes.index(fewest)} has {fewest} refreshes after " \
            f"{ticks} tREFIpb, {needed} needed, counts {self.refreshes}"

    def check_per_bank_block(self, block, req, cmd, now):
        """In per-bank refresh, with no fallback, no repayment by all-bank refresh and no
        temperature read or calibration waiting eight cycles, an urgent refresh blocks its own
        bank only. Per-bank refresh must have been in force for the last few cycles."""
        cfg, model = self.cfg, self.model
        per_bank_now = cfg.per_bank and all(cfg.per_bank_keeps_up(shift)
                                            for shift in self.shift_history)
        self.repay_seen = self.repay_seen[1:] + [cfg.refab_repays_faster()
                                                 and self.over_since_refab]
        # a temperature read or calibration may be held back for a read on its way in, so
        # the check rests while the engine's last request was one
        if (not per_bank_now or model.fallback or any(self.repay_seen)
                or cmd in (CMD_MRR, CMD_MPC)):
            return
        wide = bin(block).count("1")
        self.block_checks += 1
        assert wide <= 1, \
            f"cycle {now}: {wide} banks blocked in per-bank refresh, debt {model.debt}, " \
            f"shift {model.shift}, last {self.slot_log[-4:]}"

    def track_episode(self, urgent_refresh):
        """Stretch of urgent refreshes, from an urgent refresh request while the debt stays at
        or above the lower of its debt then and the urgent threshold. The first refresh of a
        stretch is due D_ref cycles after the credit that brought the debt to that level, but
        not before the close and spacing of a refresh (open rows, a refresh in progress) have
        passed from its request. Every further one is due T cycles after the one before."""
        cfg, debt = self.cfg, self.model.debt
        if self.episode is not None and debt < self.episode_debt:
            self.episode = None
            self.refresh_due_by = None
        if self.episode is None and urgent_refresh:
            level = min(debt, cfg.urgent_from(self.model.shift))
            self.episode = self.rise.get(level, self.last_tick)
            self.episode_debt = level
            self.first_of_episode = True
            self.refresh_due_by = max(self.episode + cfg.refresh_wait(),
                                      self.now + cfg.refresh_hold())

    def check_maint_slot(self, cmd, bank, now):
        cfg, model = self.cfg, self.model
        self.dut._log.debug("cycle %d: maint %d bank %d debt %d age %d ages %s", now, cmd, bank,
                            model.debt, model.age[bank], model.age)
        per_bank_ok = [cfg.per_bank_keeps_up(shift) for shift in self.shift_history]
        if cmd == CMD_REFPB:
            assert cfg.per_bank, f"cycle {now}: per-bank refresh in all-bank mode"
            assert any(per_bank_ok), \
                f"cycle {now}: per-bank refresh with tPBR2PBR {cfg.t_pbr2pbr} against " \
                f"tREFIpb {(T_REFI >> 4) >> model.shift}"
            self.stats["refpb"] += 1
            if model.age[bank] >= cfg.deadline:
                self.stats["forced"] += 1
            assert not model.round[bank], f"cycle {now}: bank {bank} refreshed twice in one round"
        elif cmd == CMD_REFAB:
            self.stats["refab"] += 1
            if cfg.per_bank and all(per_bank_ok):
                repaying = self.over_since_refab and cfg.refab_repays_faster()
                assert model.fallback or repaying, \
                    f"cycle {now}: all-bank refresh without fallback or an excess to repay"
                self.stats["fallback" if model.fallback else "repay_refab"] += 1
            self.over_since_refab = False
        elif cmd == CMD_MRR:
            self.stats["mrr"] += 1
        elif cmd == CMD_MPC:
            self.stats["mpc"] += 1

    def traffic_commands(self, block, busy_banks, now):
        """Row commands of the queues, obeying bank blocking."""
        banks, rng = self.banks, self.rng
        if self.seq_busy or self.power != PWR_ACTIVE or self.stall or self.hold_traffic:
            return
        mode = self.traffic
        if mode == "idle":
            open_banks = [b for b in range(NUM_BANKS) if banks.open[b] and not (block >> b) & 1]
            if open_banks and rng.random() < 0.05:
                b = rng.choice(open_banks)
                if b not in busy_banks and banks.legal(CMD_PRE, b, now + 1):
                    self.pending.append((CMD_PRE, b, "traffic"))
            return
        act_rate = self.act_rate or (0.3 if mode == "mixed" else 0.6)
        # a refresh never shares a cycle with an ACT, and the engine can hold every ACT back
        refreshing = any(cmd == CMD_REFPB for cmd, _, _ in self.pending)
        if rng.random() < act_rate and not self.act_block and not refreshing:
            closed = [b for b in range(NUM_BANKS) if not (block >> b) & 1 and b not in busy_banks
                      and banks.legal(CMD_ACT, b, now + 1)]
            if closed:
                b = rng.choice(closed)
                self.pending.append((CMD_ACT, b, "traffic"))
                self.hits[b] = mode == "stream" or rng.random() < 0.5
                return
        if mode == "mixed" and rng.random() < 0.2:
            idle_open = [b for b in range(NUM_BANKS) if banks.open[b] and b not in busy_banks
                         and not (block >> b) & 1
                         and banks.legal(CMD_PRE, b, now + 1)]
            if idle_open:
                b = rng.choice(idle_open)
                self.pending.append((CMD_PRE, b, "traffic"))
        if mode == "mixed" and rng.random() < 0.05:
            b = rng.randrange(NUM_BANKS)
            self.hits[b] = banks.open[b] and not self.hits[b]
        if mode == "stream":
            for b in range(NUM_BANKS):
                if banks.open[b]:
                    self.hits[b] = True

    # ---- phases ----
    async def run_cycles(self, count):
        for _ in range(count):
            await self.cycle()

    async def phase(self, kind, length):
        period = T_REFI >> 4
        self.dut._log.debug("cycle %d: phase %s for %d cycles", self.now, kind, length)
        if kind in ("idle", "mixed", "stream"):
            self.traffic = kind
            self.chan_idle = kind == "idle"
            await self.run_cycles(length)
        elif kind == "seq":
            # a sequence owns the bus, issues its own mode-register reads and an all-bank refresh
            self.seq_busy = True
            await self.run_cycles(2)
            self.debt_relax = max(self.debt_relax, length + 3)
            issued_refab = False
            for step in range(length):
                if step % 17 == 5 and not self.pending and step < length - 8:
                    self.pending.append((CMD_MRR, 0, "seq"))
                if (step == length // 2 and not issued_refab and not self.pending):
                    if any(self.banks.open):
                        if self.banks.legal(CMD_PREA, 0, self.now):
                            self.pending.append((CMD_PREA, 0, "seq"))
                await self.cycle()
                if (not issued_refab and step > length // 2 and not self.pending
                        and self.banks.legal(CMD_REFAB, 0, self.now)):
                    self.pending.append((CMD_REFAB, 0, "seq"))
                    self.stats["seq_refab"] += 1
                    issued_refab = True
            self.seq_busy = False
        elif kind == "arrivals":
            # idle channel with single reads heading for it, three cycles each
            self.traffic = "idle"
            self.chan_idle = True
            for _ in range(length):
                if not self.read_near and self.rng.random() < 0.04:
                    self.near_left = self.rng.randint(1, 3)
                self.read_near = self.near_left > 0
                self.near_left = max(self.near_left - 1, 0)
                await self.cycle()
            self.read_near = False
        elif kind == "stuck":
            # a read waits at the arbiter for the whole phase
            self.traffic = "idle"
            self.chan_idle = True
            self.read_near = True
            await self.run_cycles(length)
            self.read_near = False
        elif kind == "stall":
            # a long phy hold, nothing is granted
            self.stall = True
            self.debt_relax = max(self.debt_relax, length + 1)
            self.stalls.append((self.now, self.now + length))
            await self.run_cycles(length)
            self.stall = False
        elif kind == "pd":
            await self.power_down(length)
        elif kind == "sr":
            await self.self_refresh(length)

    async def power_down(self, length):
        self.traffic = "idle"
        self.chan_idle = True
        self.seq_busy = True
        self.pd_excess = True
        await self.run_cycles(3)
        self.power = PWR_PD
        await self.run_cycles(2)
        self.seq_busy = False
        waited = 0
        while waited < length and not int(self.dut.maint_req_o.value):
            await self.cycle()
            waited += 1
        # exit sequence
        self.seq_busy = True
        await self.run_cycles(3)
        self.power = PWR_ACTIVE
        await self.run_cycles(3)
        self.seq_busy = False

    async def self_refresh(self, length):
        self.traffic = "idle"
        self.chan_idle = True
        self.seq_busy = True
        self.debt_relax = max(self.debt_relax, length + 2 * T_RPAB + 20)
        await self.run_cycles(2)
        while any(self.banks.open):
            if not self.pending and self.banks.legal(CMD_PREA, 0, self.now):
                self.pending.append((CMD_PREA, 0, "seq"))
            await self.cycle()
        await self.run_cycles(T_RPAB + 2)
        self.power = PWR_SR
        debt_at_entry = self.model.debt
        await self.run_cycles(3)
        self.seq_busy = False
        await self.run_cycles(length)
        assert self.model.debt == debt_at_entry, "debt moved in self-refresh"
        self.seq_busy = True
        await self.run_cycles(3)
        self.power = PWR_ACTIVE
        await self.run_cycles(3)
        self.seq_busy = False
        self.sr_exits += 1

    async def start(self):
        self.grant_rate = 0.7
        self.refuse_per_bank = False
        self.refuse_mode_change = False
        self.prev_req = 0
        self.recover_from = None
        self.pending_shift = None
        self.prev_fallback_seen = False
        self.sr_exits = 0
        self.near_left = 0
        await self.reset()


async def run_random(dut, cfg, seed, phases, cycles_per_phase=(150, 700)):
    bench = Bench(dut, cfg, seed)
    await bench.start()
    rng = random.Random(seed * 7919)
    for kind in phases:
        low, high = cycles_per_phase
        await bench.phase(kind, rng.randint(low, high))
    return bench


def random_phases(seed, count, kinds, weights):
    rng = random.Random(seed)
    return [rng.choices(kinds, weights)[0] for _ in range(count)]


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(seed=[1, 2, 3])
async def refresh_per_bank_random(dut, seed):
    cfg = Config()
    phases = random_phases(seed, 40, ["idle", "mixed", "stream", "seq", "stall", "pd", "sr"],
                           [3, 4, 4, 1, 1, 1, 1])
    bench = await run_random(dut, cfg, seed, phases)
    stats = bench.stats
    dut._log.info("stats %s, worst age beyond deadline %d", stats, bench.max_age_excess)
    assert stats["refpb"] > bench.model.ticks // 2, "refresh fell behind"
    assert stats["urgent"] > 0, "no refresh became urgent"
    assert stats["pullin"] > 0, "no refresh was pulled in"
    expected_mrr = bench.now // cfg.temp_interval
    assert expected_mrr - 3 <= stats["mrr"] <= expected_mrr + 1, "temperature reads off interval"
    expected_mpc = bench.now // cfg.cal_interval
    assert expected_mpc - 3 <= stats["mpc"] <= expected_mpc + 1, "calibration off interval"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_postpone_and_fallback(dut):
    cfg = Config(postpone=6, pullin=2, fallback=120, temp_enable=0, cal_enable=0)
    bench = Bench(dut, cfg, 11)
    await bench.start()
    bench.grant_rate = 1.0
    await bench.phase("stream", 2500)
    # hold the debt at the limit by refusing every grant except an all-bank refresh
    assert bench.stats["urgent"] > 0, "stream never reached the limit"
    bench.refuse_per_bank = True
    bench.debt_relax = 4000
    await bench.phase("stream", 1500)
    bench.refuse_per_bank = False
    await bench.phase("stream", 1500)
    await bench.phase("idle", 1500)
    dut._log.info("stats %s, worst age beyond deadline %d", bench.stats, bench.max_age_excess)
    # the debt held above the limit is repaid by all-bank refresh before the fallback time
    assert bench.stats["fallback"] + bench.stats["repay_refab"] > 0, \
        "no all-bank refresh took over"
    assert bench.model.debt <= 0, "debt not repaid while idle"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_all_bank_mode(dut):
    cfg = Config(per_bank=0, postpone=20, pullin=8, cal_enable=0)
    phases = random_phases(5, 24, ["idle", "mixed", "stream", "seq", "pd", "sr"], [3, 3, 3, 1, 1, 1])
    bench = await run_random(dut, cfg, 5, phases)
    dut._log.info("stats %s", bench.stats)
    assert bench.stats["refpb"] == 0
    assert bench.stats["refab"] > 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_self_refresh_debt(dut):
    cfg = Config(postpone=10, pullin=3, temp_enable=0, cal_enable=0)
    bench = Bench(dut, cfg, 21)
    await bench.start()
    bench.grant_rate = 1.0
    await bench.phase("stream", 3000)
    debt_before = bench.model.debt
    assert debt_before > 0, "no debt built before self-refresh"
    refab_before = bench.stats["fallback"]
    await bench.phase("sr", 2500)
    # all-bank refresh first after exit, then the held debt is repaid
    await bench.phase("idle", 1200)
    assert bench.stats["fallback"] == refab_before + 1, "no all-bank refresh after exit"
    assert bench.model.debt <= 0, f"held debt {debt_before} not repaid"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_disabled(dut):
    cfg = Config(enable=0, temp_enable=0, cal_enable=0)
    bench = Bench(dut, cfg, 31)
    await bench.start()
    await bench.phase("mixed", 2000)
    assert bench.stats["refpb"] == 0 and bench.stats["refab"] == 0
    assert int(dut.debt_o.value) == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_enabled_before_init(dut):
    cfg = Config(temp_enable=0, cal_enable=0)
    bench = Bench(dut, cfg, 41)
    # refresh enabled in the configuration state, the channel quiet until initialization ends
    bench.init_done = False
    bench.seq_busy = True
    await bench.start()
    await bench.phase("idle", 40 * (T_REFI >> 4) + 17)
    assert bench.model.ticks == 0, "credit accrued before initialization"
    assert int(dut.debt_o.value) == 0, "debt before initialization"

    bench.init_done = True
    bench.seq_busy = False
    started = bench.now
    await bench.phase("mixed", 3000)
    await bench.phase("stream", 2000)
    await bench.phase("idle", 1500)
    stats = bench.stats
    dut._log.info("stats %s", stats)
    expected = (bench.now - started) // (T_REFI >> 4)
    assert expected - 1 <= bench.model.ticks <= expected + 1, "credit rate after initialization"
    assert stats["max_debt"] <= cfg.postpone, "debt reached the limit right after initialization"
    assert stats["refpb"] >= bench.model.ticks - cfg.postpone, "refresh fell behind"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_yields_to_reads(dut):
    cfg = Config(temp_interval=700, cal_interval=1100)
    bench = Bench(dut, cfg, 51)
    await bench.start()
    bench.grant_rate = 1.0
    for kind, length in [("arrivals", 3000), ("mixed", 800), ("arrivals", 2000), ("stuck", 2500),
                         ("arrivals", 2000), ("stream", 2500), ("arrivals", 2500)]:
        await bench.phase(kind, length)
    stats = bench.stats
    dut._log.info("stats %s", stats)
    assert stats["held"] > 20, "no refresh was held for a read on its way in"
    assert stats["near_grants"] > 0, "a read waiting at the arbiter blocked refresh for good"
    assert stats["pullin"] > 0 and stats["urgent"] > 0
    assert stats["refpb"] >= bench.model.ticks - cfg.postpone - cfg.pullin, "refresh fell behind"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_all_bank_yields_to_reads(dut):
    cfg = Config(per_bank=0, postpone=20, pullin=8, cal_enable=0, temp_interval=700)
    bench = Bench(dut, cfg, 61)
    await bench.start()
    bench.grant_rate = 1.0
    for kind, length in [("arrivals", 3000), ("stuck", 2000), ("mixed", 1000), ("arrivals", 3000)]:
        await bench.phase(kind, length)
    stats = bench.stats
    dut._log.info("stats %s", stats)
    assert stats["refpb"] == 0 and stats["refab"] > 0
    assert stats["held"] > 0, "no all-bank refresh or temperature read was held for a read"
    assert stats["near_grants"] > 0, "a read waiting at the arbiter blocked refresh for good"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_pull_in_after_init(dut):
    """The REFAB of initialization pays nothing, so an idle channel pulls in exactly
    PULLIN_LIMIT refreshes after it, stops there, and pulls in again after traffic."""
    cfg = Config(pullin=6, temp_enable=0, cal_enable=0)
    period = T_REFI >> 4
    bench = Bench(dut, cfg, 71)
    bench.init_done = False
    bench.seq_busy = True
    await bench.start()
    bench.grant_rate = 1.0
    bench.pending.append((CMD_REFAB, 0, "seq"))
    await bench.run_cycles(T_RFCAB + 4)
    bench.init_done = True
    bench.seq_busy = False

    for kind, periods in (("idle", 12), ("mixed", 5), ("idle", 12)):
        ticks = bench.model.ticks
        refreshes = bench.stats["refpb"]
        await bench.phase(kind, periods * period)
        paid = bench.stats["refpb"] - refreshes
        earned = bench.model.ticks - ticks
        dut._log.info("%s: %d refreshes for %d credits, debt %d", kind, paid, earned,
                      bench.model.debt)
        if kind == "idle":
            # a credit earned in the last cycles is paid a few cycles later
            for _ in range(8):
                if bench.model.debt == -cfg.pullin:
                    break
                await bench.cycle()
            assert bench.model.debt == -cfg.pullin, \
                f"idle channel left at debt {bench.model.debt}, pull-in limit {cfg.pullin}"
    assert bench.stats["refpb"] == bench.model.ticks + cfg.pullin, \
        f"{bench.stats['refpb']} refreshes for {bench.model.ticks} credits"
    assert bench.stats["pullin"] >= 2 * cfg.pullin, bench.stats


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_power_down_wait(dut):
    """While power-down entry waits, an idle channel starts no refresh below the postpone
    limit. The debt climbs from the pull-in limit and is held at or below the postpone limit
    by urgent refreshes alone (at the limit or for a bank at its deadline), and once the wait
    ends the channel pulls in again."""
    cfg = Config(pullin=6, temp_enable=0, cal_enable=0)
    period = T_REFI >> 4
    bench = Bench(dut, cfg, 73)
    await bench.start()
    bench.grant_rate = 1.0
    await bench.phase("idle", 12 * period)
    assert bench.model.debt <= 0, f"idle channel left at debt {bench.model.debt}"

    dut.pd_wait_i.value = 1
    below_limit = bench.stats["below_limit"]
    urgent = bench.stats["urgent"]
    highest = bench.model.debt
    for _ in range((cfg.pullin + cfg.postpone + 4) * period):
        await bench.cycle()
        highest = max(highest, bench.model.debt)
    started = bench.stats["below_limit"] - below_limit
    urgent = bench.stats["urgent"] - urgent
    dut._log.info("waiting: %d urgent refreshes, %d below the limit, debt %d, highest %d",
                  urgent, started, bench.model.debt, highest)
    assert started == 0, f"{started} refreshes below the limit while power-down entry waited"
    assert urgent >= 2, f"{urgent} refreshes at the postpone limit"
    assert highest <= cfg.postpone, f"debt reached {highest}, postpone limit {cfg.postpone}"

    dut.pd_wait_i.value = 0
    await bench.phase("idle", (cfg.pullin + cfg.postpone + 4) * period)
    for _ in range(8):
        if bench.model.debt == -cfg.pullin:
            break
        await bench.cycle()
    assert bench.model.debt == -cfg.pullin, \
        f"idle channel left at debt {bench.model.debt}, pull-in limit {cfg.pullin}"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_temperature_skips_earlier_reads(dut):
    """Temperature reads closer together than the read latency, and sequences that end just
    after their own MRR: only the data of the latest temperature read sets the derating."""
    cfg = Config(temp_interval=7, derate=[0, 1, 0, 1, 0, 1, 0, 1], cal_enable=0)
    bench = Bench(dut, cfg, 51)
    await bench.start()
    for index in range(24):
        await bench.phase("idle" if index % 2 else "mixed", 97 + 13 * index)
        bench.seq_busy = True
        bench.debt_relax = max(bench.debt_relax, 12)
        await bench.run_cycles(3)
        while bench.pending:
            await bench.cycle()
        bench.pending.append((CMD_MRR, 0, "seq"))
        await bench.run_cycles(1 + index % 3)
        bench.seq_busy = False
    stats = bench.stats
    dut._log.info("stats %s", stats)
    assert stats["temp_skipped"] > 0, "no temperature read overtaken by the next"
    assert stats["seq_skipped"] > 0, "no sequence read ahead of a temperature read"


def slots_between(bench, first, last, cmds):
    return [entry for entry in bench.slot_log if first <= entry[0] <= last and entry[1] in cmds]


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(per_bank=[1, 0], held=[False, True])
async def refresh_switch_join(dut, per_bank, held):
    """At the switch join the engine issues only the refreshes that fall due, with the
    precharges they need, also in banks whose held entries still hit. It pulls in nothing and
    issues no temperature read or calibration command until the join ends."""
    cfg = Config(per_bank=per_bank, postpone=8 if per_bank else 20, pullin=4,
                 temp_interval=350, cal_interval=500)
    bench = Bench(dut, cfg, 81 + 2 * per_bank + int(held))
    await bench.start()
    bench.grant_rate = 1.0
    await bench.phase("stream", 1500)

    # drained or held queues, the sequencer waiting at the join
    bench.hold_traffic = True
    bench.chan_idle = not held
    bench.traffic = "stream" if held else "idle"
    bench.due_only = True
    start = bench.now
    debts = []
    for _ in range(2500):
        await bench.cycle()
        debts.append(bench.model.debt)
    end = bench.now

    refresh_cmds = (CMD_REFPB,) if per_bank else (CMD_REFAB,)
    refreshes = slots_between(bench, start + 1, end, refresh_cmds)
    # a REFAB also falls due at the urgent threshold, when that is below 16
    due = 1 if per_bank else min(16, cfg.urgent_from(max(cfg.derate)))
    dut._log.info("join: %d refreshes, debt %d to %d, peak %d", len(refreshes), debts[0],
                  debts[-1], max(debts))
    assert refreshes, "no refresh at the join"
    for cycle, _, _, debt in refreshes:
        assert debt >= due, f"cycle {cycle}: refresh at the join with debt {debt}, not due"
    assert not slots_between(bench, start + 1, end, (CMD_MRR, CMD_MPC)), \
        "temperature read or calibration at the join"
    assert max(debts[400:]) <= due, f"debt rose to {max(debts[400:])}"
    assert min(debts) >= min(debts[0], 0, due - 16), "refresh pulled in at the join"

    # after the join the due temperature read and calibration follow at once
    bench.due_only = False
    bench.hold_traffic = False
    bench.chan_idle = True
    bench.traffic = "idle"
    resume = bench.now
    await bench.phase("idle", 400)
    issued = slots_between(bench, resume, resume + 40, (CMD_MRR, CMD_MPC))
    assert {cmd for _, cmd, _, _ in issued} == {CMD_MRR, CMD_MPC}, issued
    if per_bank:
        # a credit earned in the last cycles is paid a few cycles later
        for _ in range(8):
            if bench.model.debt == -cfg.pullin:
                break
            await bench.cycle()
        assert bench.model.debt == -cfg.pullin, \
            f"no pull-in after the join: debt {bench.model.debt}, {bench.slot_log[-6:]}"
    else:
        pulled = [entry for entry in slots_between(bench, resume, bench.now, (CMD_REFAB,))
                  if entry[3] < 16]
        assert pulled, f"no pull-in after the join: {bench.slot_log[-6:]}"


def maintenance_bound(cfg):
    """D_temp of the specification with the testbench's timing. Its PRE waits only for tRAS
    and its MRR and MPC are never held by data-bus timing, and its tRTW is 0, so M is the
    latency and spacing alone."""
    close = T_RAS
    wait_mr = 24
    return close + max(T_RP + cfg.t_pbr2pbr, T_RPAB + cfg.t_rfcab) + 2 * wait_mr + 8


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(mode=["per_bank", "per_bank_repay", "all_bank"])
async def refresh_maintenance_behind_one_refresh(dut, mode):
    """With the debt at the postpone limit most of the time, and above it after holds while
    the excess is repaid, a due temperature read or calibration command waits behind one
    refresh at most and issues within D_temp, not counting the holds. The reads fall due
    every TEMP_INTERVAL cycles whatever their delay."""
    temp_interval, cal_interval = 230, 370
    # the fallback time is far beyond the test, and enables the all-bank repayment
    timing = {"t_pbr2pbr": 3, "t_rfcab": 60} if mode == "per_bank_repay" else {}
    cfg = Config(per_bank=int(mode != "all_bank"), postpone=1, pullin=1, fallback=60000,
                 temp_interval=temp_interval, cal_interval=cal_interval, derate=[0] * 8,
                 **timing)
    bench = Bench(dut, cfg, 91 + len(mode))
    await bench.start()
    bench.grant_rate = 1.0
    # A REFAB takes the debt to minus 15, far below the pull-in limit of 1, so the limit is
    # reached less often than the phases suggest, and they are run twice.
    phases = (("stream", 2000), ("stall", 700), ("mixed", 1500), ("stall", 1100),
              ("stream", 1500), ("stall", 900), ("mixed", 1500))
    for kind, length in phases * 2:
        await bench.phase(kind, length)

    first = bench.due_log[0]
    temp_due = list(range(first, bench.now, temp_interval))
    cal_due = list(range(first, bench.now, cal_interval))
    predicted = set(temp_due) | set(cal_due)
    assert set(bench.due_log) <= predicted, \
        f"maintenance fell due at {sorted(set(bench.due_log) - predicted)[:4]}"

    def held(first, last):
        return sum(max(0, min(last, end) - max(first, begin)) for begin, end in bench.stalls)

    bound = maintenance_bound(cfg)
    worst = 0
    behind_one = 0
    for dues, cmd in ((temp_due, CMD_MRR), (cal_due, CMD_MPC)):
        issued = [cycle for cycle, c, _, _ in bench.slot_log if c == cmd]
        waiting = list(dues)
        for cycle in issued:
            served = [d for d in waiting if d < cycle]
            assert served, f"cycle {cycle}: command {cmd} issued without falling due"
            due = served[0]
            # reads that fell due while one waited are merged with it
            waiting = [d for d in waiting if d >= cycle]
            ahead = slots_between(bench, due + 1, cycle - 1, (CMD_REFPB, CMD_REFAB))
            assert len(ahead) <= 1, \
                f"command {cmd} due at {due} issued at {cycle} behind refreshes {ahead}"
            behind_one += len(ahead)
            wait = cycle - due - held(due, cycle)
            assert wait <= bound, f"command {cmd} due at {due} issued at {cycle}, bound {bound}"
            worst = max(worst, wait)
        assert len(waiting) <= 1, f"command {cmd} never issued for dues {waiting}"
    dut._log.info("stats %s, longest wait %d of %d, %d behind a refresh", bench.stats, worst,
                  bound, behind_one)
    assert bench.stats["urgent"] > 50, "the postpone limit was seldom reached"
    assert behind_one > 0, "no maintenance waited behind a refresh"


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(mode=["all_bank", "per_bank", "fallback_off"])
async def refresh_repay_after_hold(dut, mode):
    """After a hold the excess is repaid at the rate of the specification, REFABs one tRFCab
    apart when they pay faster and REFPBs otherwise, and the debt is back at the postpone
    limit by h + C + (K - 1) T, counting the credits that accrue meanwhile."""
    if mode == "all_bank":
        cfg = Config(postpone=6, pullin=2, temp_enable=0, cal_enable=0, fallback=60000)
    elif mode == "per_bank":
        cfg = Config(postpone=6, pullin=2, temp_enable=0, cal_enable=0, fallback=60000,
                     t_pbr2pbr=3, t_rfcab=60)
    else:
        # the fallback disabled, so all-bank refresh is not used even where it pays faster
        cfg = Config(postpone=6, pullin=2, temp_enable=0, cal_enable=0, t_pbr2pbr=3)
    all_bank = cfg.refab_repays_faster()
    assert all_bank == (mode == "all_bank")
    period = T_REFI >> 4
    if all_bank:
        step, credits, close = cfg.t_rfcab, 16, T_RAS + T_RPAB + 8
    else:
        close = T_RAS + T_RP + 8
        step, credits = max(cfg.t_pbr2pbr, close), 1
    bench = Bench(dut, cfg, 101 + int(all_bank))
    await bench.start()
    bench.grant_rate = 1.0
    await bench.phase("mixed", 1500)

    for hold_periods in (9, 14, 10, 30):
        await bench.phase("mixed", 300)
        await bench.phase("stall", hold_periods * period)
        h = bench.now
        excess = bench.model.debt - cfg.postpone
        assert excess > 0, f"hold of {hold_periods} tREFIpb left no excess"
        count = max(1, -(-((excess + 1) * period + close - step) // (credits * period - step)))
        back_by = h + close + (count - 1) * step
        back_at = None
        while back_at is None:
            await bench.cycle()
            if bench.model.debt <= cfg.postpone:
                back_at = bench.now - 1
            assert bench.now <= back_by + 2, \
                f"excess {excess} from cycle {h} not repaid by {back_by}: " \
                f"{[e for e in bench.slot_log if e[0] >= h]}"
        repaid = slots_between(bench, h, back_at, (CMD_REFPB, CMD_REFAB))
        kinds = {cmd for _, cmd, _, _ in repaid}
        assert kinds == {CMD_REFAB if all_bank else CMD_REFPB}, repaid
        assert repaid[0][0] <= h + close, f"first repayment refresh at {repaid[0][0]}, h {h}"
        for earlier, later in zip(repaid, repaid[1:]):
            assert later[0] - earlier[0] <= step, \
                f"repayment refreshes at {earlier[0]} and {later[0]}, step {step}"
        assert back_at <= back_by, f"debt back at the limit in {back_at}, bound {back_by}"
        dut._log.info("hold %d tREFIpb: excess %d repaid by %d refreshes in %d cycles, bound %d",
                      hold_periods, excess, len(repaid), back_at - h, back_by - h)
    assert bench.stats["repay_refab"] > 0 if all_bank else bench.stats["refab"] == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(t_pbr2pbr=[36, 20])
async def refresh_per_bank_constraint(dut, t_pbr2pbr):
    """Per-bank refresh only while 8 tPBR2PBR <= 7 tREFIpb at the derating in force, all-bank
    refresh otherwise, and the debt kept at the postpone limit either way. With tPBR2PBR of 36
    no derating allows per-bank refresh, with 20 only the underated rate does."""
    cfg = Config(t_pbr2pbr=t_pbr2pbr, postpone=8, pullin=2, temp_interval=250, cal_enable=0,
                 fallback=0)
    phases = random_phases(111, 14, ["idle", "mixed", "stream"], [1, 2, 2])
    bench = await run_random(dut, cfg, 111, phases)
    stats = bench.stats
    dut._log.info("stats %s", stats)
    assert stats["refab"] > 0, "no all-bank refresh where per-bank refresh cannot keep up"
    if cfg.per_bank_keeps_up(0):
        assert stats["refpb"] > 0, "no per-bank refresh at the underated rate"
    else:
        assert stats["refpb"] == 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
@cocotb.parametrize(mode=["per_bank", "all_bank"])
async def refresh_urgent_held_to_deadline(dut, mode):
    """At the highest derating in use, where D_ref is several credit intervals, the scheduler
    grants each urgent refresh only in the last cycle that the specification allows: the
    first of a stretch D_ref cycles after the credit that brought the debt to the urgent
    threshold, each further one T cycles after the one before. The debt must never pass the
    postpone limit. A refresh made urgent only at the limit would let it pass by about
    D_ref / R credits."""
    if mode == "per_bank":
        # per-bank refresh still holds at shift 1 (R 20), and T of 16 is within R
        cfg = Config(postpone=12, pullin=2, derate=[0, 0, 0, 0, 1, 1, 1, 1], fallback=0)
        hot = 1
    else:
        # all-bank refresh keeps up to shift 3 (R 5)
        cfg = Config(per_bank=0, postpone=40, pullin=4, derate=[0, 0, 0, 0, 3, 3, 3, 3],
                     cal_enable=0)
        hot = 3
    interval = (T_REFI >> 4) >> hot
    assert cfg.refresh_wait() > 3 * interval, "D_ref must span several credits"
    if mode == "per_bank":
        assert cfg.per_bank_keeps_up(hot) and cfg.refresh_step() <= interval
    bench = Bench(dut, cfg, 131 + hot)
    await bench.start()
    bench.grant_rate = 1.0
    bench.late = True
    for kind, length in (("stream", 2500), ("mixed", 1200), ("stream", 3000), ("idle", 600),
                         ("stream", 2500), ("mixed", 1500), ("stream", 2000)):
        await bench.phase(kind, length)
    stats = bench.stats
    dut._log.info("stats %s, held %d cycles, longest wait %d of D_ref %d, urgent from %d, "
                  "peak debt %d, limit %d", stats, bench.late_stats["held"],
                  bench.late_stats["longest"], cfg.refresh_wait(), cfg.urgent_from(hot),
                  stats["max_debt"], cfg.postpone)
    assert bench.late_stats["held"] > 20 * cfg.refresh_wait(), "urgent refreshes seldom held"
    assert bench.late_stats["longest"] >= cfg.refresh_wait(), \
        "no urgent refresh was held for D_ref"
    assert stats["max_debt"] <= cfg.postpone
    assert stats["max_debt"] >= cfg.urgent_from(hot), "the urgent threshold was never reached"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_urgent_threshold_of_project_sets(dut):
    """The urgent threshold of every project timing set, at every derating table maximum,
    with TEMP_ENABLE set and clear and at several postpone limits, against
    max(POSTPONE_LIMIT - ceil(D_ref / R_hot), 1) computed from the specification's
    formulas by the project's refresh debt model."""
    cfg = Config(temp_enable=0, cal_enable=0, enable=0)
    bench = Bench(dut, cfg, 141)
    await bench.start()
    checked = 0
    for point, timing in enumerate(load_timing_sets()):
        for name in ("t_refi", "t_rfcpb", "t_rfcab", "t_pbr2pbr", "t_ras", "t_rp", "t_rpab",
                     "t_wr", "wl", "t_rtp", "t_wtr_l", "t_mrd", "t_rtw"):
            getattr(dut, f"{name}_i").value = getattr(timing, name)
        dut.ratio_i.value = timing.ratio_code
        for hot in range(8):
            for temp_enable in (0, 1):
                for postpone in (1, 16, 32, 63):
                    dut.derate_i.value = sum(((hot if i == 5 else 0) << (3 * i))
                                             for i in range(8))
                    dut.temp_enable_i.value = temp_enable
                    dut.postpone_limit_i.value = postpone
                    # the specification gives the threshold 20 cycles to follow a change
                    for _ in range(20):
                        await RisingEdge(dut.clk_i)
                    shift = hot if temp_enable else 0
                    interval = refresh_interval(timing, shift)
                    wait = refresh_due_wait(timing)
                    lead = 63 if interval == 0 else min(-(-wait // interval), 63)
                    expected = max(postpone - lead, 1)
                    seen = dut.u_dut.u_credit.urgent_from_q.value.to_signed()
                    assert seen == expected, \
                        f"point {point}, shift {shift}, limit {postpone}: urgent from " \
                        f"{seen}, expected {expected} (lead {lead})"
                    checked += 1
    dut._log.info("%d thresholds checked", checked)


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_refab_floor(dut):
    """All-bank refresh with the urgent threshold at 1 and a pull-in limit of 8. An urgent
    REFAB at a debt of 1 pays down to minus 15, not to minus the pull-in limit, and credits
    accrue from there. While the channel is idle a REFAB is pulled in only as far as minus
    the pull-in limit."""
    cfg = Config(per_bank=0, postpone=4, pullin=8, temp_enable=0, cal_enable=0)
    assert cfg.urgent_from(0) == 1
    bench = Bench(dut, cfg, 151)
    await bench.start()
    bench.grant_rate = 1.0
    bench.traffic = "stream"
    bench.chan_idle = False
    payments = []
    for _ in range(4000):
        before = bench.model.debt
        await bench.cycle()
        # the model has stepped to the next cycle, and the design's debt is checked against it
        after = bench.model.debt
        if after < before - 1:
            payments.append((bench.now, before, after))
    dut._log.info("REFAB payments under traffic (cycle, debt before, after): %s", payments[:8])
    from_one = [(cycle, after) for cycle, before, after in payments if before == 1]
    assert from_one, f"no REFAB at a debt of 1: {payments[:8]}"
    assert all(after == -15 for _, after in from_one), \
        f"REFAB at a debt of 1 left the debt at {from_one[:4]}, expected -15"

    # a higher limit, so that the idle channel pulls in before a refresh is urgent
    while bench.model.debt >= 0:
        await bench.cycle()
    cfg.postpone = 30
    dut.postpone_limit_i.value = cfg.postpone
    idle_from = bench.now
    await bench.phase("idle", 60 * (T_REFI >> 4))
    pulled = [e for e in bench.slot_log if e[1] == CMD_REFAB and e[0] > idle_from]
    dut._log.info("idle REFABs (cycle, command, bank, debt): %s", pulled[:8])
    assert len(pulled) >= 2, "no REFAB pulled in while idle"
    assert all(debt - 16 >= -cfg.pullin for _, _, _, debt in pulled), \
        f"idle pull-in below minus the pull-in limit: {pulled[:4]}"
    assert bench.model.debt >= -cfg.pullin


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_limit_low_status(dut):
    """limit_low_o is high exactly while POSTPONE_LIMIT is not above G, checked at G and
    G + 1 for every project timing set and derating table maximum, 20 cycles after each
    change of the limit or of the derating table. G is computed by the project's refresh
    debt model from the specification's formulas."""
    cfg = Config(temp_enable=0, cal_enable=0, enable=0)
    bench = Bench(dut, cfg, 161)
    await bench.start()
    dut.temp_enable_i.value = 1
    checked = 0
    by_derating = 0
    previous = None
    for point, timing in enumerate(load_timing_sets()):
        for name in ("t_refi", "t_rfcpb", "t_rfcab", "t_pbr2pbr", "t_ras", "t_rp", "t_rpab",
                     "t_wr", "wl", "t_rtp", "t_wtr_l", "t_mrd", "t_rtw"):
            getattr(dut, f"{name}_i").value = getattr(timing, name)
        dut.ratio_i.value = timing.ratio_code
        for hot in range(8):
            lead = urgent_lead(timing, hot)
            # the derating changes first under the limit of the previous step
            limits = [limit for limit in (lead, lead + 1) if 1 <= limit <= 63]
            for index, limit in enumerate(limits):
                if index == 0 and previous is not None:
                    dut.derate_i.value = (hot << 15)
                    for _ in range(20):
                        await RisingEdge(dut.clk_i)
                    await Timer(100, unit="ps")
                    expected = int(previous <= lead)
                    seen = int(dut.limit_low_o.value)
                    assert seen == expected, \
                        f"point {point}: derating {hot}, limit {previous}, G {lead}: " \
                        f"limit_low_o {seen} 20 cycles after the derating change"
                    by_derating += 1
                dut.derate_i.value = (hot << 15)
                dut.postpone_limit_i.value = limit
                for _ in range(20):
                    await RisingEdge(dut.clk_i)
                await Timer(100, unit="ps")
                seen = int(dut.limit_low_o.value)
                assert seen == int(limit <= lead), \
                    f"point {point}: derating {hot}, limit {limit}, G {lead}: limit_low_o {seen}"
                previous = limit
                checked += 1
    dut._log.info("%d limits checked, %d after a derating change", checked, by_derating)
    assert by_derating > 0


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_urgent_step_with_activates(dut):
    """Per-bank refresh with the urgent threshold at 1 and tPBR2PBR above the close, so that
    T is tPBR2PBR, under traffic that issues an ACT whenever it may. Holds raise the debt,
    and while it stays at or above the threshold every urgent REFPB must follow the one
    before within T, although ACTs count toward tRRD and tFAW of the next REFPB."""
    cfg = Config(postpone=4, pullin=2, t_pbr2pbr=20, temp_enable=0, cal_enable=0, fallback=0)
    threshold = cfg.urgent_from(0)
    step = cfg.refresh_step()
    assert threshold == 1 and cfg.per_bank_keeps_up(0) and step == cfg.t_pbr2pbr
    bench = Bench(dut, cfg, 171)
    bench.banks.activate_spacing = True
    await bench.start()
    bench.grant_rate = 1.0
    bench.traffic = "mixed"
    bench.chan_idle = False
    bench.act_rate = 1.0
    gaps = []
    held = 0
    for _ in range(12):
        await bench.phase("stall", 8 * (T_REFI >> 4))
        seen = len(bench.slot_log)
        last = None
        for _ in range(800):
            await bench.cycle()
            for cycle, cmd, _, _ in bench.slot_log[seen:]:
                if cmd == CMD_REFPB:
                    if last is not None:
                        gaps.append((last, cycle - last))
                    last = cycle
            seen = len(bench.slot_log)
            if bench.model.debt < threshold:
                last = None
            held += bench.act_block
    slow = [(cycle, gap) for cycle, gap in gaps if gap > step]
    dut._log.info("%d urgent REFPB steps, longest %d of T %d, ACTs held in %d cycles",
                  len(gaps), max((gap for _, gap in gaps), default=0), step, held)
    assert len(gaps) >= 50, f"precondition: only {len(gaps)} urgent REFPBs in a row"
    assert not slow, f"urgent REFPBs more than T {step} apart (previous cycle, gap): {slow[:6]}"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_rounds_across_repayments(dut):
    """Thirty PHY holds under traffic, each long enough to take the debt past the postpone
    limit, so that REFABs repay the excess in the middle of a round of REFPBs. A REFAB leaves
    the round as it was, so every bank keeps up with the elapsed time: after k whole tREFIpb
    intervals each has had at least floor((k - 1) / 16) - P refreshes. The testbench window is
    64 tREFIpb, which with the postpone limit of 8 leaves a hold headroom of 40 and gives P 3."""
    cfg = Config(postpone=8, pullin=2, temp_enable=0, cal_enable=0, fallback=60000)
    assert cfg.refab_repays_faster()
    period = T_REFI >> 4
    window = 64
    headroom = window - NUM_BANKS - cfg.postpone
    bench = Bench(dut, cfg, 181)
    bench.keep_up_allowance = -(-(cfg.postpone + headroom) // NUM_BANKS)
    await bench.start()
    rng = random.Random(181)
    for _ in range(30):
        await bench.phase("mixed", rng.randint(200, 1500))
        # from at least minus the pull-in limit to above the postpone limit, within the headroom
        await bench.phase("stall", rng.randint(cfg.postpone + cfg.pullin + 2, 20) * period)
    await bench.phase("mixed", 1000)
    stats = bench.stats
    dut._log.info("stats %s, refreshes %s after %d tREFIpb, least margin %d", stats,
                  bench.refreshes, bench.model.ticks, bench.keep_up_worst)
    assert stats["repay_refab"] >= 30, f"precondition: {stats['repay_refab']} repayment REFABs"
    assert stats["refpb"] > 10 * NUM_BANKS, "precondition: few per-bank refreshes"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_rounds_after_forced_repayment(dut):
    """Twelve PHY holds under traffic, each begun while the round still owes some banks and
    long enough to take every bank past its own deadline. With the fallback disabled the
    excess is repaid by urgent REFPBs. Counted from the issued commands, no bank may have a
    second REFPB in a round before every bank still owed has had its first, and every bank
    keeps floor((k - 1) / 16) - P refreshes after k whole tREFIpb. The testbench window is
    64 tREFIpb, which with the postpone limit of 8 leaves a hold headroom of 40 and gives P 3."""
    cfg = Config(postpone=8, pullin=2, derate=[0] * 8, fallback=0)
    assert not cfg.refab_repays_faster()
    window = 64
    headroom = window - NUM_BANKS - cfg.postpone
    allowance = -(-(cfg.postpone + headroom) // NUM_BANKS)
    bench = Bench(dut, cfg, 197)
    await bench.start()
    rng = random.Random(197)

    # round and refresh counts kept from the slot commands
    done = set()
    seen = 0
    refreshes = [0] * NUM_BANKS
    margins = []

    def audit():
        nonlocal seen
        for cycle, cmd, bank, _ in bench.slot_log[seen:]:
            if cmd == CMD_REFAB:
                refreshes[:] = [count + 1 for count in refreshes]
            if cmd != CMD_REFPB:
                continue
            owed = sorted(set(range(NUM_BANKS)) - done)
            assert bank not in done, \
                f"cycle {cycle}: second REFPB of the round to bank {bank} while banks {owed} " \
                f"are still owed, ages {bench.model.age}"
            refreshes[bank] += 1
            done.add(bank)
            if len(done) == NUM_BANKS:
                done.clear()
        seen = len(bench.slot_log)
        ticks = bench.model.ticks
        needed = (ticks - 1) // NUM_BANKS - allowance
        margins.append(min(refreshes) - needed)
        assert min(refreshes) >= needed, \
            f"cycle {bench.now}: {min(refreshes)} refreshes of bank " \
            f"{refreshes.index(min(refreshes))} after {ticks} tREFIpb, {needed} needed, " \
            f"counts {refreshes}"

    async def run(cycles):
        for _ in range(cycles):
            await bench.cycle()
            audit()

    bench.chan_idle = False
    for _ in range(12):
        bench.traffic = rng.choice(["mixed", "stream"])
        await run(rng.randint(200, 1500))
        wanted = rng.randint(8, 14)
        waited = 0
        while len(done) < wanted:
            assert waited < 2000, f"precondition: round stuck at {sorted(done)}"
            await run(1)
            waited += 1

        # hold for a number of credits, so that every bank passes its deadline
        credits = rng.randint(cfg.deadline + 2, headroom - 2)
        start = bench.model.ticks
        bench.stall = True
        bench.debt_relax = WATCHDOG
        while bench.model.ticks - start < credits:
            await run(1)
        bench.debt_relax = 1
        bench.stall = False
        assert min(bench.model.age) >= cfg.deadline, \
            f"precondition: ages {bench.model.age} after the hold, deadline {cfg.deadline}"
        owed_at_hold = set(range(NUM_BANKS)) - done
        assert done, "precondition: the round owes every bank at the end of the hold"

        # per-bank repayment
        excess = bench.model.debt - cfg.postpone
        assert excess > 0, f"precondition: hold of {credits} tREFIpb left no excess"
        first = len(bench.slot_log)
        while bench.model.debt > cfg.postpone:
            await run(1)
        repaid = [e for e in bench.slot_log[first:] if e[1] in (CMD_REFPB, CMD_REFAB)]
        assert repaid and all(cmd == CMD_REFPB for _, cmd, _, _ in repaid), repaid
        dut._log.info("hold of %d tREFIpb with banks %s owed: excess %d repaid by REFPBs to %s",
                      credits, sorted(owed_at_hold), excess, [b for _, _, b, _ in repaid])
    await run(1000)
    assert refreshes == bench.refreshes, \
        f"counts {refreshes} against the bench's {bench.refreshes}"
    dut._log.info("refreshes %s after %d tREFIpb, least margin %d, stats %s", refreshes,
                  bench.model.ticks, min(margins), bench.stats)
    assert bench.stats["refab"] == 0, "precondition: an all-bank refresh was issued"


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def refresh_derating_falls_during_all_bank(dut):
    """Per-bank refresh where a derating shift of 3 breaks 8 tPBR2PBR <= 7 R, so that the
    engine refreshes all banks at that shift. The device's temperature value moves between
    1 (shift 3) and 0 (shift 0) every 100 to 400 cycles under traffic, so the derating often
    falls after an urgent all-bank refresh has blocked every bank and before its REFAB. Once
    per-bank refresh is back, with no fallback and no repayment, an urgent refresh blocks its
    own bank only, so traffic reaches the other banks between the REFPBs."""
    cfg = Config(postpone=30, pullin=2, temp_interval=100, temp_mask=0x07, temp_shift=0,
                 derate=[0, 3, 0, 0, 0, 0, 0, 0], cal_enable=0, fallback=0)
    assert cfg.per_bank_keeps_up(0) and not cfg.per_bank_keeps_up(3)
    bench = Bench(dut, cfg, 191)
    bench.check_block = True
    await bench.start()
    rng = random.Random(191)
    bench.device_temp = 0
    falls_in_all_bank = 0
    for _ in range(160):
        bench.device_temp ^= 1
        bench.traffic = "mixed"
        bench.chan_idle = False
        refusing = 0
        for _ in range(rng.randint(100, 400)):
            shift = bench.model.shift
            bench.refuse_mode_change = refusing > 0
            refusing = max(refusing - 1, 0)
            await bench.cycle()
            if shift != bench.model.shift:
                # A request of the mode being left can still be granted in the cycles that
                # the new derating takes to reach the engine, so the scheduler grants no
                # refresh in those cycles.
                refusing = 6
            if shift == 3 and bench.model.shift == 0:
                # the PREA of an all-bank refresh issued shortly before, and no REFAB since
                last = [e for e in bench.slot_log if e[1] in (CMD_PREA, CMD_REFAB)][-1:]
                if last and last[0][1] == CMD_PREA and bench.now - last[0][0] < 30:
                    falls_in_all_bank += 1
    stats = bench.stats
    dut._log.info("stats %s, %d falls with an all-bank refresh under way, %d cycles checked",
                  stats, falls_in_all_bank, bench.block_checks)
    assert falls_in_all_bank >= 4, \
        f"precondition: {falls_in_all_bank} falls of the derating during an all-bank refresh"
    assert stats["refpb"] > 0 and stats["refab"] > 0
    assert bench.block_checks > 10000, "precondition: per-bank blocking seldom checked"
