#!/usr/bin/env python3
"""Double-precision model of the servo loop of the Servo chapter.

usage: servo_model.py compare LOG [--decisions FILE] [--guarded FILE] [--holdover-exact]
       servo_model.py closed-loop [--seeds N] [--exchanges N] [--settle N] [--integer-rate]
       servo_model.py pps-loop [--ppb PPB ...] [--phase NS ...] [--slew-threshold NS] [--seconds N] [--judged N]
"""

import argparse
import copy
import math
import sys
from fractions import Fraction

import numpy as np

UNIT = 2.0 ** 17
ONE_WAY_LIMIT = 2 ** 47 - 1
STEP_LIMIT = (10 ** 9 - 1) * 2 ** 17
S32_MIN, S32_MAX = -(2 ** 31), 2 ** 31 - 1
S64_MIN, S64_MAX = -(2.0 ** 63), 2.0 ** 63 - 1
MEAS_PPS = 2
# mean delay of the synchronizer, 4.8 ns in units of 2^-16 ns rounded to the nearest
PPS_SYNC_DELAY = 314_573

# last cycle after the hand-over in which a phase change still cancels a measurement in the datapath,
# by the decision it reached, and the first cycle after the hand-over at which it had been accepted
IN_FLIGHT = {'reject': 4, 'none': 10, 'step': 10, 'slew': 10, 'rate': 18}
CHECK_BEFORE = 11
CHECK_AFTER = 1
ACCEPTED_AT = 6
# the holdover count restarts this many cycles after the hand-over of an accepted measurement
COUNT_RESTART = 6
# a holdover request served in an idle cycle has its rate command presented this many cycles later
HOLDOVER_COMMAND = 3


def clamp(value, low, high):
    return low if value < low else high if value > high else value


class Config:
    FIELDS = ('window', 'interval_log2', 'kp', 'ki', 'gate', 'step_threshold', 'slew_threshold',
              'lock_threshold', 'holdover_timeout', 'servo_enable', 'source_pps', 'slew_bound')

    def __init__(self, **fields):
        self.window = 32
        self.interval_log2 = 12
        self.kp = 2294
        self.ki = 10276
        self.gate = 1000
        self.step_threshold = 5000
        self.slew_threshold = 1000
        self.lock_threshold = 50
        self.holdover_timeout = 65536
        self.servo_enable = 1
        self.source_pps = 0
        self.slew_bound = 2 ** 28
        for key, value in fields.items():
            setattr(self, key, value)

    @property
    def sub_window(self):
        return 1 if self.window < 4 else self.window // 4

    @property
    def interval(self):
        return clamp(self.interval_log2, 8, 31)


class Action:
    def __init__(self, kind, value=None, real=None):
        self.kind = kind
        self.value = value
        self.real = real
        self.holdover = False

    def __repr__(self):
        return f'{self.kind} {self.value}' + ('' if self.real is None else f' ({self.real:.6f})')


class Servo:
    """State of one time base, every quantity a float64."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.integrator = np.float64(0.0)
        self.pi_updates = 0
        self.lock_count = 0
        self.locked = False
        self.holdover = False
        self.pi_started = False
        self.last_accept = None
        self.guard = None
        self.pending_guard = 0
        self.clear_window()

    def clear_window(self):
        self.current = [None, None]
        self.count = 0
        self.completed = []
        self.rejects = 0
        self.accepted = 0
        self.locked = False
        self.lock_count = 0
        self.fresh = True

    # slew guard loaded by the done answer of the servo's own slew in cycle d: G - j x B in cycle d + 1 + j
    def load_guard(self, cycle):
        self.fresh = False
        self.guard = (self.pending_guard, cycle, self.cfg.slew_bound)

    # a software slew of the time base loads the guard from its amount (2^-32 ns), which stands for
    # |theta| x 2^15, and leaves freshness to the window clear of its phase change
    def load_software_guard(self, cycle, amount):
        guard = abs(amount) + self.cfg.slew_bound * 2 ** (self.cfg.interval + 1)
        self.guard = (guard, cycle, self.cfg.slew_bound)

    def guard_active(self, cycle):
        if self.guard is None:
            return False
        amount, loaded, bound = self.guard
        steps = cycle - loaded - 1
        return steps >= 0 and (bound == 0 or steps * bound < amount)

    def guard_end(self):
        amount, loaded, bound = self.guard
        return loaded + 1 + -(-amount // bound)

    def window_min(self):
        values = [m for m in self.completed] + ([tuple(self.current)] if self.count else [])
        if not values:
            return None
        return min(v[0] for v in values), min(v[1] for v in values)

    def take(self, a, b, cycle):
        """One measurement in units of 2^-17 ns. Returns the action or None."""
        cfg = self.cfg
        a = np.float64(clamp(a, -ONE_WAY_LIMIT, ONE_WAY_LIMIT))
        b = np.float64(clamp(b, -ONE_WAY_LIMIT, ONE_WAY_LIMIT))

        # gate
        minima = self.window_min()
        if minima is not None and cfg.gate != 0:
            limit = np.float64(cfg.gate) * UNIT
            if a - minima[0] > limit or b - minima[1] > limit:
                self.rejects += 1
                if self.rejects >= cfg.window:
                    self.clear_window()
                return Action('reject')

        # window
        self.rejects = 0
        self.last_accept = cycle
        self.holdover = False
        if self.count == 0:
            self.current = [a, b]
        else:
            self.current = [min(self.current[0], a), min(self.current[1], b)]
        self.count += 1
        if self.count >= cfg.sub_window:
            self.completed = [tuple(self.current)] + self.completed[:2]
            self.current = [None, None]
            self.count = 0
        ma, mb = self.window_min()
        theta = np.floor((ma - mb) / 2.0)
        self.theta = theta
        self.fresh_at_decision = self.fresh
        self.accepted = min(self.accepted + 1, 127)
        if self.accepted < cfg.sub_window:
            return Action('none')

        # decision
        magnitude = abs(theta)
        if cfg.step_threshold != 0 and magnitude >= np.float64(cfg.step_threshold) * UNIT:
            m = min(magnitude, np.float64(STEP_LIMIT))
            step = (int(theta > 0), 0, int(np.floor(m / UNIT)), int(np.fmod(m, UNIT)) * 2 ** 15)
            self.clear_window()
            return Action('step', step)
        if cfg.slew_threshold != 0 and cfg.slew_bound != 0 and (
                self.fresh or magnitude >= np.float64(cfg.slew_threshold) * UNIT):
            self.clear_window()
            self.pending_guard = int(magnitude) * 2 ** 15 + cfg.slew_bound * 2 ** (cfg.interval + 1)
            return Action('slew', int(-theta) * 2 ** 15)
        return self.pi(theta)

    def pi(self, theta):
        cfg = self.cfg
        level = cfg.interval
        e = np.float64(clamp(theta, S32_MIN, S32_MAX))
        p = np.float64(cfg.kp) * e
        proportional = clamp(p * np.float64(2.0 ** (31 - level)), S64_MIN, S64_MAX)
        q = np.float64(cfg.ki) * e
        integral = q * np.float64(2.0 ** (23 - level))
        self.integrator = np.float64(clamp(self.integrator + integral, S64_MIN, S64_MAX))
        y = clamp(proportional + self.integrator, S64_MIN, S64_MAX)
        self.pi_updates += 1
        self.pi_started = True
        self.fresh = False
        if abs(theta) <= np.float64(cfg.lock_threshold) * UNIT:
            self.lock_count += 1
            if self.lock_count >= 8:
                self.locked = True
        else:
            self.lock_count = 0
            self.locked = False
        return Action('rate', None, float(-y / 2.0 ** 32))

    def enter_holdover(self):
        self.clear_window()
        self.holdover = True
        action = Action('rate', None, float(-self.integrator / 2.0 ** 32))
        action.holdover = True
        return action


def pps_measurement(epoch, sec, ns, frac, delay):
    """Epoch, saturated flag and the two one-way terms (2^-17 ns) of the servo measurement of a 1PPS edge
    from the time base in the cycle that first shows the synchronized level, Pulse per second chapter."""
    modulus = 2 ** 48 * 10 ** 9 * 2 ** 16
    stamp = ((sec * 10 ** 9 + ns) * 2 ** 16 + (frac >> 16) - PPS_SYNC_DELAY - delay) % modulus
    stamp_ns = (stamp >> 16) % 10 ** 9
    stamp_frac = stamp & 0xFFFF
    theta = stamp_ns * 2 ** 16 + stamp_frac if stamp_ns < 5 * 10 ** 8 else (stamp_ns - 10 ** 9) * 2 ** 16 + stamp_frac
    return epoch, 0, 2 * theta, -2 * theta


def rate_ok(real, word, updates):
    """Rate word against the model's real value, the Servo chapter's bound."""
    if real >= S32_MAX + 1:
        return word == S32_MAX
    if real < S32_MIN:
        return word == S32_MIN
    slack = updates * 2.0 ** -21
    return -slack <= real - word < 1 + slack


# comparison against a logged run

def parse_log(path):
    events = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith('#'):
                continue
            try:
                kind = words[0]
                values = [int(w) for w in words[1:]]
                if kind == 'config':
                    # the slew bound may be left off, and is then the Registers chapter's reset value
                    if len(values) not in (1 + len(Config.FIELDS), 2 + len(Config.FIELDS)):
                        raise ValueError('field count')
                    events.append((values[1], 0, 'config', values[0], Config(**dict(zip(Config.FIELDS, values[2:])))))
                elif kind == 'meas':
                    if len(values) != 8:
                        raise ValueError('field count')
                    events.append((values[0], 2, 'meas', values[1], values[2:]))
                elif kind == 'command':
                    if len(values) != 11:
                        raise ValueError('field count')
                    events.append((values[0], 3, 'command', values[1], values[2:]))
                elif kind == 'answer':
                    if len(values) != 3:
                        raise ValueError('field count')
                    events.append((values[0], 4, 'answer', values[1], values[2]))
                elif kind == 'pps':
                    if len(values) != 7:
                        raise ValueError('field count')
                    events.append((values[0], 1, 'pps', values[1], values[2:]))
                elif kind == 'phase':
                    if len(values) != 2:
                        raise ValueError('field count')
                    events.append((values[0], 1, 'phase', values[1], None))
                elif kind == 'swslew':
                    # done answer of a software slew, after the phase change of its cycle and before
                    # a measurement handed over in it, whose check falls in the guard's first cycle
                    if len(values) != 3:
                        raise ValueError('field count')
                    events.append((values[0], 1.5, 'swslew', values[1], values[2]))
                elif kind == 'end':
                    if len(values) != 1:
                        raise ValueError('field count')
                    events.append((values[0], 5, 'end', -1, None))
                else:
                    raise ValueError(f'unknown record {kind}')
            except (ValueError, IndexError) as error:
                raise SystemExit(f'servo compare: {path}:{number}: cannot parse ({error}): {line.strip()}')
    events.sort(key=lambda e: (e[0], e[1]))
    return events


class Holdover:
    """When a time base requests holdover, from the Holdover section's count."""

    def __init__(self):
        self.first_rate = None
        self.enabled_since = None

    def due(self, servo):
        cfg = servo.cfg
        if not cfg.holdover_timeout or not cfg.servo_enable or servo.holdover or self.first_rate is None:
            return None
        starts = [self.first_rate, self.enabled_since if self.enabled_since is not None else 0]
        if servo.last_accept is not None:
            starts.append(servo.last_accept + COUNT_RESTART)
        if servo.guard is not None and servo.guard[2] != 0:
            starts.append(servo.guard_end())
        return max(starts) + cfg.holdover_timeout


def compare(path, decisions_path=None, guarded_path=None, holdover_exact=False):
    events = parse_log(path)
    if not any(e[2] == 'end' for e in events):
        print('servo compare: FAIL, the log has no end record')
        return 1
    servos = {}
    holdovers = {}
    expected = {}
    phases = {}
    faults = []
    counts = dict(measurements=0, pps_checked=0, rejected=0, discarded=0, cancelled=0, guarded=0, steps=0, slews=0,
                  rates=0,
                  holdovers=0, dropped=0)
    last_kind = {}
    worst = 0.0
    edges = {}
    # estimate and freshness of every measurement that reached the decision, for tests that aim at a threshold
    decisions = []
    guarded = []
    for cycle, _, kind, tb, payload in events:
        if kind == 'phase':
            phases.setdefault(tb, []).append(cycle)
        elif kind == 'pps':
            edges.setdefault(tb, [])
    for cycle, _, kind, tb, payload in events:
        servo = servos.get(tb)

        # holdover requests due in or before this cycle are served first
        for index, other in servos.items():
            due = holdovers[index].due(other)
            if due is not None and due <= cycle:
                expected.setdefault(index, []).append((other.enter_holdover(), due))
                counts['holdovers'] += 1

        if kind == 'config':
            if servo is None:
                servos[tb] = servo = Servo(payload)
                holdovers[tb] = Holdover()
                if payload.servo_enable:
                    holdovers[tb].enabled_since = cycle
            else:
                if payload.servo_enable and not servo.cfg.servo_enable:
                    holdovers[tb].enabled_since = cycle
                servo.cfg = payload
        elif kind == 'phase':
            if servo is not None:
                servo.clear_window()
        elif kind == 'swslew':
            if servo is not None:
                servo.load_software_guard(cycle, payload)
        elif kind == 'pps':
            edges[tb].append((cycle, pps_measurement(*payload)))
        elif kind == 'meas':
            meas_kind, epoch, bus_epoch, saturated, a, b = payload
            counts['measurements'] += 1
            if meas_kind == MEAS_PPS and tb in edges:
                if not edges[tb]:
                    faults.append(f'cycle {cycle}: tb {tb} 1PPS measurement without an edge')
                else:
                    since, wanted = edges[tb].pop(0)
                    counts['pps_checked'] += 1
                    if (epoch, saturated, a, b) != wanted:
                        faults.append(f'cycle {cycle}: tb {tb} 1PPS measurement epoch {epoch} saturated {saturated} '
                                      f'a {a} b {b}, model {wanted} from the edge synchronized in cycle {since}')
            if servo is None:
                faults.append(f'cycle {cycle}: measurement for tb {tb} before its configuration')
                continue
            cfg = servo.cfg
            from_pps = meas_kind == MEAS_PPS
            if not cfg.servo_enable or from_pps != bool(cfg.source_pps):
                continue

            # a running slew guard drops the measurement at the check without a count
            if servo.guard_active(cycle + 1):
                counts['guarded'] += 1
                guarded.append(f'guarded {cycle} {tb}')
                continue

            # epoch check in cycle t + 1
            near = [c for c in phases.get(tb, []) if cycle - CHECK_BEFORE <= c <= cycle + CHECK_AFTER]
            if epoch != bus_epoch or near:
                counts['discarded'] += 1
                continue

            # a phase change while the measurement is in the datapath cancels it
            trial = copy.deepcopy(servo)
            action = trial.take(a, b, cycle)
            later = [c for c in phases.get(tb, []) if cycle + CHECK_AFTER < c <= cycle + IN_FLIGHT[action.kind]]
            if later:
                counts['discarded'] += 1
                counts['cancelled'] += 1
                if action.kind != 'reject' and later[0] >= cycle + ACCEPTED_AT:
                    servo.holdover = False
                    servo.last_accept = cycle
                    servo.rejects = 0
                continue
            servos[tb] = servo = trial
            if action.kind == 'reject':
                decisions.append(f'decision {cycle} {tb} reject 0 {int(trial.fresh)}')
            else:
                decisions.append(f'decision {cycle} {tb} {action.kind} {int(trial.theta)} {int(trial.fresh_at_decision)}')
            if action.kind == 'reject':
                counts['rejected'] += 1
            elif action.kind != 'none':
                expected.setdefault(tb, []).append((action, cycle))
        elif kind == 'command':
            step, rate, slew, neg, sec, ns, frac, word, slew_value = payload
            owed = expected.get(tb)
            if not owed:
                faults.append(f'cycle {cycle}: tb {tb} command (step {step} rate {rate} slew {slew}) that the model '
                              f'does not predict')
                continue
            action, since = owed.pop(0)
            last_kind[tb] = action.kind
            if rate and tb in holdovers and holdovers[tb].first_rate is None:
                holdovers[tb].first_rate = cycle
            if action.kind == 'step':
                counts['steps'] += 1
                ok = step == 1 and rate == 0 and slew == 0 and (neg, sec, ns, frac) == action.value
            elif action.kind == 'slew':
                counts['slews'] += 1
                ok = slew == 1 and step == 0 and rate == 0 and slew_value == action.value
            else:
                counts['rates'] += 1
                ok = rate == 1 and step == 0 and slew == 0 and rate_ok(action.real, word, servos[tb].pi_updates)
                if ok and S32_MIN <= action.real < S32_MAX + 1:
                    worst = max(worst, abs(action.real - word - 0.5))
            # the testbench keeps the datapath idle around every holdover request
            if ok and holdover_exact and action.holdover and cycle != since + HOLDOVER_COMMAND:
                faults.append(f'cycle {cycle}: tb {tb} holdover rate command, model requests holdover in cycle '
                              f'{since}, command expected in cycle {since + HOLDOVER_COMMAND}')
            if not ok:
                faults.append(f'cycle {cycle}: tb {tb} command step {step} rate {rate} slew {slew} value '
                              f'({neg} {sec} {ns} {frac}) rate {word} slew {slew_value}, model {action} '
                              f'from cycle {since}')
        elif kind == 'answer':
            if payload == 1:
                counts['dropped'] += 1
            elif servo is not None and last_kind.get(tb) == 'slew':
                servo.load_guard(cycle)
            last_kind[tb] = None
    for tb, waiting in edges.items():
        for since, wanted in waiting:
            faults.append(f'tb {tb}: no measurement for the edge synchronized in cycle {since}')
    for tb, owed in expected.items():
        for action, since in owed:
            faults.append(f'tb {tb}: no command for the model\'s {action} from cycle {since}')
    if decisions_path:
        with open(decisions_path, 'w') as out:
            out.write(''.join(line + '\n' for line in decisions))
    if guarded_path:
        with open(guarded_path, 'w') as out:
            out.write(''.join(line + '\n' for line in guarded))
    summary = ', '.join(f'{value} {key}' for key, value in counts.items())
    print(f'servo compare: {summary}, largest |r - w - 1/2| {worst:.6f} rate-word steps')
    for fault in faults[:20]:
        print(f'servo compare: {fault}')
    if counts['measurements'] == 0:
        print('servo compare: FAIL, no measurements in the log')
        return 1
    if faults:
        print(f'servo compare: FAIL, {len(faults)} differences')
        return 1
    print('servo compare: PASS')
    return 0


# closed loop under the requirements' servo test conditions

class Plant:
    """Slave time base against the master in ns, advanced cycle by cycle in closed form."""

    CYCLE = 3.2

    def __init__(self, offset_ns, ppm, slew_bound):
        self.error = offset_ns
        self.drift = -ppm * 1e-6 * self.CYCLE
        self.rate = 0.0
        self.pending = 0.0
        self.bound = slew_bound * 2.0 ** -32
        self.cycle = 0

    def advance(self, cycle):
        count = cycle - self.cycle
        if count <= 0:
            return
        self.error += count * (self.rate * 2.0 ** -32 + self.drift)
        if self.pending != 0.0 and self.bound > 0.0:
            moved = min(abs(self.pending), count * self.bound)
            moved = math.copysign(moved, self.pending)
            self.error += moved
            self.pending -= moved
        self.cycle = cycle


def closed_loop_run(seed, cfg, exchanges, settle, integer_rate, interval=4096, link_ns=5000.0,
                    variation_ns=100.0, outlier_prob=0.05, outlier_ns=50_000.0, ppm=40.0, offset_ns=200_000.0,
                    slew_bound=2 ** 28, response_cycles=400):
    rng = np.random.default_rng(seed)
    sign = 1.0 if seed % 2 else -1.0
    plant = Plant(-sign * offset_ns, ppm, slew_bound)
    servo = Servo(cfg)
    errors = []
    counts = dict(steps=0, slews=0, rejects=0)

    def link_delay():
        value = link_ns + rng.exponential(variation_ns)
        if rng.random() < outlier_prob:
            value += outlier_ns
        return value

    def quantize(ns):
        return 2.0 * round(ns * 65536.0)

    for k in range(exchanges):
        base = (k + 1) * interval
        plant.advance(base)
        errors.append(plant.error)
        d_ms = link_delay()
        master_to_slave = plant.error + d_ms * (1.0 + ppm * 1e-6)
        plant.advance(base + interval // 2)
        d_sm = link_delay()
        slave_to_master = -plant.error + d_sm * (1.0 + ppm * 1e-6)
        plant.advance(base + interval // 2 + response_cycles + 40)
        if servo.guard_active(plant.cycle + 1):
            continue
        action = servo.take(quantize(master_to_slave), quantize(slave_to_master), plant.cycle)
        plant.advance(plant.cycle + 12)
        if action.kind == 'step':
            neg, _, ns, frac = action.value
            plant.error += (-1.0 if neg else 1.0) * (ns + frac * 2.0 ** -32)
            counts['steps'] += 1
        elif action.kind == 'slew':
            plant.pending = action.value * 2.0 ** -32
            servo.load_guard(plant.cycle + 1)
            counts['slews'] += 1
        elif action.kind == 'rate':
            word = action.real
            if integer_rate:
                word = clamp(math.floor(word), S32_MIN, S32_MAX)
            plant.rate = word
        elif action.kind == 'reject':
            counts['rejects'] += 1
    tail = np.abs(np.array(errors[settle:settle + 1000]))
    within = float(np.mean(tail <= 16.0)) if tail.size else 0.0
    return within, float(tail.max()) if tail.size else math.inf, float(np.percentile(tail, 99)), counts


def closed_loop(arguments):
    cfg = Config()
    results = []
    for seed in range(1, arguments.seeds + 1):
        within, worst, p99, counts = closed_loop_run(seed, cfg, arguments.exchanges, arguments.settle,
                                                     arguments.integer_rate)
        results.append(within)
        print(f'seed {seed:3}: {100 * within:6.2f} % within 16 ns, 99th percentile {p99:7.2f} ns, '
              f'worst {worst:9.2f} ns, {counts["steps"]} steps, {counts["slews"]} slews, '
              f'{counts["rejects"]} rejected')
    passed = sum(1 for r in results if r >= 0.99)
    print(f'closed loop, chapter defaults, {"integer" if arguments.integer_rate else "real"} rate words: '
          f'{passed} of {len(results)} seeds meet 99 % within 16 ns over exchanges '
          f'{arguments.settle + 1} to {arguments.settle + 1000}, lowest {100 * min(results):.2f} %')
    return 0 if passed == len(results) else 1


# one time base steered from the 1PPS input

PPS_CONFIG = dict(window=4, interval_log2=28, kp=32768, ki=65535, gate=0, step_threshold=0, lock_threshold=50,
                  holdover_timeout=10 ** 9, source_pps=1, slew_bound=2 ** 28)
PPS_BOUND = (-2.7, 2.7)


def pps_loop_run(ppb, seconds, phase_ns, slew_threshold, lead_ns=20_000):
    """Time error (ns) at every edge of an ideal 1PPS source, with the oscillator ppb fast (slow when negative)."""
    oscillator = Fraction(ppb) / 10 ** 9
    servo = Servo(Config(slew_threshold=slew_threshold, **PPS_CONFIG))
    plant = Plant(phase_ns, 0.0, PPS_CONFIG['slew_bound'])
    plant.drift = float(Fraction(16, 5) * oscillator / (1 + oscillator))
    errors = []
    actions = dict(step=0, slew=0, rate=0, guarded=0)
    for j in range(seconds):
        position = (lead_ns + j * 10 ** 9) * (1 + oscillator) * Fraction(5, 16)
        rise = math.floor(position)
        part = float(position - rise)
        plant.advance(rise)
        per_cycle = plant.drift + plant.rate * 2.0 ** -32
        errors.append(plant.error + part * per_cycle)

        # the reading is the time base two cycles after the cycle holding the edge, less the synchronizer's
        # compensation
        shown = plant.error - part * 3.2 / float(1 + oscillator) + 2 * (3.2 + plant.rate * 2.0 ** -32)
        theta = math.floor(shown * 65536.0) - PPS_SYNC_DELAY
        handed = rise + 12
        plant.advance(handed)
        if servo.guard_active(handed + 1):
            actions['guarded'] += 1
            continue
        action = servo.take(2 * theta, -2 * theta, handed)
        if action.kind == 'step':
            neg, _, ns, frac = action.value
            plant.advance(handed + 23)
            plant.error += (-1.0 if neg else 1.0) * (ns + frac * 2.0 ** -32)
        elif action.kind == 'slew':
            plant.advance(handed + 22)
            plant.pending = action.value * 2.0 ** -32
            servo.load_guard(handed + 13)
        elif action.kind == 'rate':
            plant.advance(handed + 30)
            plant.rate = clamp(math.floor(action.real), S32_MIN, S32_MAX)
        if action.kind in actions:
            actions[action.kind] += 1
    return errors, actions


def pps_slew_threshold(ppb):
    """The Servo chapter's table: 2.5 x |y| x 10^9 ns or more, and at least the reset value."""
    return max(1000, math.ceil(2.5 * abs(ppb)))


def pps_loop(arguments):
    status = 0
    low, high = PPS_BOUND
    judged_from = arguments.seconds - arguments.judged
    worst_low, worst_high = math.inf, -math.inf
    for ppb in arguments.ppb:
        threshold = arguments.slew_threshold or pps_slew_threshold(ppb)
        for phase_ns in arguments.phase:
            errors, actions = pps_loop_run(ppb, arguments.seconds, phase_ns, threshold)
            tail = errors[judged_from:]
            if not tail:
                print(f'oscillator {ppb:+g} ppb: no edge from second {judged_from} on')
                status = 1
                continue
            outside = [j for j, e in enumerate(errors) if not low <= e <= high]
            settled = outside[-1] + 1 if outside else 0
            ok = all(low <= e <= high for e in tail)
            status |= 0 if ok else 1
            worst_low, worst_high = min(worst_low, min(tail)), max(worst_high, max(tail))
            print(f'oscillator {ppb:+g} ppb, phase {phase_ns:+.2f} ns, slew threshold {threshold} ns: '
                  f'{actions["step"]} steps, {actions["slew"]} slews, {actions["rate"]} rate commands, '
                  f'edges {judged_from} to {arguments.seconds - 1} from {min(tail):.3f} to {max(tail):.3f} ns '
                  f'{"within" if ok else "NOT within"} {low} to {high} ns, every edge from second {settled} on within',
                  flush=True)
    print(f'1PPS loop, model only: edges {judged_from} to {arguments.seconds - 1} of every run from {worst_low:.3f} '
          f'to {worst_high:.3f} ns, {"PASS" if status == 0 else "FAIL"}')
    return status


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    one = commands.add_parser('compare')
    one.add_argument('log')
    one.add_argument('--decisions', help='writes each decision with its estimate and freshness')
    one.add_argument('--guarded', help='writes each measurement that a slew guard drops')
    one.add_argument('--holdover-exact', action='store_true',
                     help='each holdover rate command in the third cycle after the request')
    loop = commands.add_parser('closed-loop')
    loop.add_argument('--seeds', type=int, default=20)
    loop.add_argument('--exchanges', type=int, default=1512)
    loop.add_argument('--settle', type=int, default=512)
    loop.add_argument('--integer-rate', action='store_true')
    pps = commands.add_parser('pps-loop')
    pps.add_argument('--ppb', type=float, nargs='+',
                     default=[0.001, -0.001, 0.003, -0.003, 0.01, -0.01, 0.03, -0.03, 0.1, -0.1, 0.3, -0.3, 1.0, -1.0, 10.0, -10.0, 1000.0, -1000.0])
    pps.add_argument('--phase', type=float, nargs='+', default=[700.3, -1501.7, 0.77, 2.9])
    pps.add_argument('--slew-threshold', type=int, default=0, help='ns, 0 for the value of the table')
    pps.add_argument('--seconds', type=int, default=4000)
    pps.add_argument('--judged', type=int, default=2000)
    arguments = parser.parse_args()
    if arguments.command == 'compare':
        return compare(arguments.log, arguments.decisions, arguments.guarded, arguments.holdover_exact)
    if arguments.command == 'pps-loop':
        return pps_loop(arguments)
    return closed_loop(arguments)


if __name__ == '__main__':
    sys.exit(main())
