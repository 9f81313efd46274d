# =============================================================================
# law_ref.py : reference control law and drive stage
# =============================================================================
"""Control law and drive stage of the Fine-Pointing Controller chapter,
sections 3 and 4, one tick at a time on exact integers."""

NUM_AXES = 2
NUM_SECTIONS = 4


def sat(value, bits):
    low = -(1 << (bits - 1))
    high = (1 << (bits - 1)) - 1
    return min(max(value, low), high)


class Events:
    """Counts of the corner cases a run has reached."""

    def __init__(self):
        self.counts = {}

    def hit(self, name, count=1):
        self.counts[name] = self.counts.get(name, 0) + count


class LawRef:
    def __init__(self, events=None):
        self.events = events if events is not None else Events()
        self.hard_reset()

    # -------------------------------------------------------------------------
    # Resets and load
    # -------------------------------------------------------------------------
    def hard_reset(self):
        self.clear_states()
        self.last = [0] * NUM_AXES
        self.over = [False] * NUM_AXES
        self.under = [False] * NUM_AXES

    def clear_states(self):
        zero = [[0] * NUM_SECTIONS for _ in range(NUM_AXES)]
        self.x1 = [row[:] for row in zero]
        self.x2 = [row[:] for row in zero]
        self.y1 = [row[:] for row in zero]
        self.y2 = [row[:] for row in zero]
        self.base = [0] * NUM_AXES
        self.v = [0] * NUM_AXES
        self.over = [False] * NUM_AXES
        self.under = [False] * NUM_AXES

    def load(self):
        self.clear_states()
        self.base = self.last[:]
        self.v = self.base[:]

    # -------------------------------------------------------------------------
    # One axis of the law
    # -------------------------------------------------------------------------
    def run_axis(self, cfg, axis, err):
        ev = self.events
        m = cfg["matrix"][axis]
        u_full = (m[0] * err[0] + m[1] * err[1] + (1 << 14)) >> 15
        u = sat(u_full, 24)
        if u != u_full:
            ev.hit("u_sat")
        dead = abs(u) <= cfg["int_db"]
        x = u
        new = []
        for k in range(NUM_SECTIONS):
            shift, bypass, integ = cfg["sect"][axis][k]
            b0, b1, b2, a1, a2 = cfg["coef"][axis][k]
            if bypass:
                new.append((0, 0, 0, 0))
                ev.hit("bypass")
                continue
            xp = x
            if integ:
                windup = (self.over[axis] and x > 0) or (self.under[axis] and x < 0)
                if dead or windup:
                    xp = 0
                    if dead and x != 0:
                        ev.hit("deadband_zero")
                    if windup and not dead:
                        ev.hit("windup_hi" if x > 0 else "windup_lo")
                elif x != 0:
                    ev.hit("integ_pass")
            acc = (b0 * xp + b1 * self.x1[axis][k] + b2 * self.x2[axis][k]
                   - a1 * self.y1[axis][k] - a2 * self.y2[axis][k])
            assert -(1 << 55) <= acc < (1 << 55)
            y_full = (acc + (1 << (14 + shift))) >> (15 + shift)
            y = sat(y_full, 24)
            if y != y_full:
                ev.hit("y_sat")
            ev.hit("shift%d" % shift)
            if a1 <= -(1 << 23) + (1 << 12) and shift == 7:
                ev.hit("a1_near_m2")
            new.append((xp, self.x1[axis][k], y, self.y1[axis][k]))
            x = y
        v_full = self.base[axis] + ((x + (1 << 7)) >> 8)
        v = sat(v_full, 16)
        if v != v_full:
            ev.hit("v_sat")
        return v, new

    # -------------------------------------------------------------------------
    # Drive stage
    # -------------------------------------------------------------------------
    def drive(self, cfg, axis, target):
        ev = self.events
        lo, hi = cfg["limit"][axis]
        slew = cfg["slew"]
        last = self.last[axis]
        over = target > hi
        under = target < lo
        s = min(max(target, last - slew), last + slew)
        d = min(max(s, lo), hi)
        if s != target:
            ev.hit("slewed")
        if lo > hi:
            ev.hit("lo_above_hi")
        elif d != s:
            ev.hit("clamped")
        if abs(d - last) > slew:
            ev.hit("clamp_past_slew")
        if slew == 0:
            ev.hit("slew_zero")
        return d, over, under

    # -------------------------------------------------------------------------
    # Tick
    # -------------------------------------------------------------------------
    def tick(self, cfg, plan, ex, ey):
        ev = self.events
        err = [ex - cfg["setpoint"][0], ey - cfg["setpoint"][1]]
        if plan["load"]:
            self.load()
            ev.hit("load")
        law_v = self.v[:]
        updates = [None] * NUM_AXES
        if plan["run"]:
            for axis in range(NUM_AXES):
                law_v[axis], updates[axis] = self.run_axis(cfg, axis, err)
        words, overs, unders = [], [], []
        for axis in range(NUM_AXES):
            if plan["target"] == "law":
                target = law_v[axis]
            elif plan["target"] == "last":
                target = self.last[axis]
            else:
                target = plan["given"][axis]
            d, over, under = self.drive(cfg, axis, target)
            words.append(d)
            overs.append(over)
            unders.append(under)
        if plan["run"]:
            for axis in range(NUM_AXES):
                for k, (x1, x2, y1, y2) in enumerate(updates[axis]):
                    self.x1[axis][k] = x1
                    self.x2[axis][k] = x2
                    self.y1[axis][k] = y1
                    self.y2[axis][k] = y2
            self.v = law_v
            self.over = overs[:]
            self.under = unders[:]
        self.last = words[:]
        return {"word": words, "over": overs, "under": unders,
                "ran": bool(plan["run"]), "err": err}
