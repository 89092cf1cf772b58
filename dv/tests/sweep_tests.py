import random

import cocotb
import pyuvm

from env.base_test import YdmTest
from env.sequences import play, read_item, write_item
from feature_tests import mixed_traffic
from model.burst import Ax
from ops_tests import switch
from progress_audit import ProgressAudit, oldest_urgent_bound

# the smallest age cap that still lets an entry wait for its row cycle and a turnaround, and
# the largest that the field holds
AGE_CAP_RANGE = (64, 4095)


def scheduler_settings(rng, wrq_depth, age_cap):
    """Random scheduler registers with the given age cap."""
    low = rng.randint(1, wrq_depth // 2)
    high = rng.randint(low + 1, wrq_depth)
    return {
        "SCHED_WM": {"wr_high_wm": high, "wr_low_wm": low,
                     "min_batch": rng.choice((1, 2, 4, 8, 16, 32))},
        "SCHED_AGE": {"age_cap": age_cap},
        "SCHED_PAGE": {"page_policy": rng.randrange(3), "fast_act_en": rng.randrange(2),
                       "page_timeout": rng.choice((4, 16, 64)),
                       "page_timeout_min": 4, "page_timeout_max": rng.choice((16, 64, 255))},
    }


class SweepRun(YdmTest):
    """Random mixed traffic at one operating point with random scheduler settings from the
    test's seed. Every byte is checked by the reference model, and every tracked write must
    issue within the progress audit's deadline, so a write starved by a livelock fails.
    The age cap is the smallest useful value, the largest, or a log-uniform draw between
    them, by the seed modulo 3."""

    max_cycles = 60_000
    stall_limit = 6000
    point = 0
    cycles = {"small": 10_000, "large": 5000}

    def settings(self):
        settings = super().settings()
        rng = random.Random(self.seed * 31 + self.point)
        index = self.seed
        smallest, largest = AGE_CAP_RANGE
        if index % 3 == 0:
            age_cap = smallest
        elif index % 3 == 1:
            age_cap = largest
        else:
            age_cap = round(smallest * (largest / smallest) ** rng.random())
        depth = settings.regmap.wrq_depth
        settings.fields.update(scheduler_settings(rng, depth, age_cap))
        self.age_cap = age_cap
        return settings

    async def body(self):
        env = self.env
        cfg = self.cfg
        if self.point != cfg.init_point:
            await switch(env, self.point)
        audit = ProgressAudit(env, cfg)
        used = set()
        amap = cfg.address_map()
        hot = []
        while len(hot) < 24:
            key = (self.rng.randrange(cfg.num_channels), self.rng.randrange(16),
                   self.rng.randrange(1, 64), self.rng.randrange(64))
            if key not in used:
                used.add(key)
                hot.append(amap.to_addr(*key))
        self.running = True

        def fresh(rng):
            while True:
                key = (rng.randrange(cfg.num_channels), rng.randrange(16),
                       rng.randrange(64, 1 << 12), rng.randrange(64))
                if key not in used:
                    used.add(key)
                    return amap.to_addr(*key)

        def stream(rng):
            shared = mixed_traffic(rng, hot)
            index = 0
            while self.running:
                if rng.random() < 0.3:
                    yield shared.item()
                else:
                    ax = Ax(id=index % 8, addr=fresh(rng), len=1, size=5)
                    yield write_item(rng, ax) if rng.random() < 0.35 else read_item(ax)
                index += 1
        env.backpressure(rready=0.1, bready=0.1, wgap=0.1)
        for port in range(cfg.num_ports):
            env.agent(port).driver.limit = 24
        start = env.cycle
        traffic = cocotb.start_soon(play(env, {p: stream(random.Random(self.rng.random()))
                                               for p in range(cfg.num_ports)}))
        await env.clocks(self.cycles[self.build])
        self.running = False
        await traffic
        await env.quiesce()

        bound = oldest_urgent_bound(cfg, self.point)
        cost = max(t.t_rpab + t.t_rfcab for t in cfg.timing)
        figures = audit.check_writes(bound, self.age_cap, cost)
        figures.update(audit.check_oldest(bound, self.age_cap, cost))
        reads = audit.read_waits()
        stats = env.scoreboard.model.stats
        result = {"build": self.build, "point": self.point, "seed": self.seed,
                  "settings": {name: cfg.fields[name]
                               for name in ("SCHED_WM", "SCHED_AGE", "SCHED_PAGE")},
                  "bound": bound, "cycles": env.cycle - start,
                  "read_pieces": stats["read_pieces"], "retired": stats["retired"],
                  "read_wait_max": max(reads, default=None),
                  "utilization": [round(d.stats["busy"] / max(env.cycle - start, 1), 3)
                                  for d in env.devices], **figures}
        env.record(f"test_progress_sweep_{self.build}_{self.point}_{self.seed}", **result)
        self.logger.info(f"sweep: {result}")
        assert stats["read_pieces"] > 0 and stats["retired"] > 0, dict(stats)


@pyuvm.test()
class SweepPoint0(SweepRun):
    point = 0


@pyuvm.test()
class SweepPoint1(SweepRun):
    point = 1


@pyuvm.test()
class SweepPoint2(SweepRun):
    point = 2


@pyuvm.test()
class SweepPoint3(SweepRun):
    point = 3
