"""Overpower shutdown at the top level."""

import numpy as np

import dirlib_bench as db
import hdfe_model as hm
import hdfe_model_regs as regs
import ofdm

FULL_POWER = 1 << 30
THRESH = FULL_POWER // 2
BIG = 31130
QUIET_RMS = 0.1
ZERO_WITHIN = 64
TAG_LEAD = 24


class ProtBench(db.Bench):
    """Bench with fault clears, tag commits placed on a sample and the protected model."""

    def __init__(self, sim, name, **kwargs):
        super().__init__(sim, name, **kwargs)
        self.clears = [[] for _ in range(self.num_ant)]
        self.plans = [[] for _ in range(self.num_ant)]
        for ant in self.ants:
            words = ofdm.random_words(len(ant.words), seed=100 + ant.number, rms=QUIET_RMS)
            self.set_samples(ant.number, words)

    def burst(self, number, first, length=1):
        """Full-scale samples from input sample first on, rotating in phase."""
        ant = self.ants[number]
        for offset in range(length):
            angle = 0.9 * offset
            i_part = int(round(BIG * np.cos(angle)))
            q_part = int(round(BIG * np.sin(angle)))
            ant.words[first + offset] = int(hm.join_words(i_part, q_part))

    def unprotected_run(self, number, count):
        """Model of an antenna's first count input samples with protection off, and the samples it fires on."""
        record = self.ants[number]
        path = hm.TxPath(self.num_lut, pulses=self.model_pulses(number), luts=self.model_luts(number))
        model = path.run(record.words[:count], record.tuser[:count], self.planned_commits(number)[0],
                         group=record.segments[0].group, bank=record.segments[0].bank,
                         protection=hm.Protection(False, [], stop=None))
        return model, list(path.output.fires)

    def goto(self, number, count):
        left = count - self.ants[number].count
        if left < 0:
            raise ValueError(f"antenna {number} is already at sample {self.ants[number].count}, past {count}")
        if left:
            self.step(number, left)

    def clear_fault(self, number, refused=False):
        self.apb_w(regs.ant_reg(number, regs.ANT_OVP_STATUS), 1 << regs.OVP_FAULT_BIT, err=refused)
        if not refused:
            self.clears[number].append(self.ants[number].count)

    def check_fault(self, number, fault):
        self.apb_r(regs.ant_reg(number, regs.ANT_OVP_STATUS), int(fault), 1 << regs.OVP_FAULT_BIT)

    def check_irq(self, number, lsb, value):
        self.apb_r(regs.REG_IRQ_STATUS, int(value) << (lsb + number), 1 << (lsb + number))

    def land(self, number, request):
        """Model bookkeeping of a symbol or tag commit once it has landed."""
        self._land(self.ants[number], request)

    def fill_tags(self, number):
        tags = [int(event.fields[1], 16) for event in self.result.events("tag") if int(event.fields[0]) == number]
        requests = [request for request in self.ants[number].requests if request["mode"] == regs.MODE_TAG]
        assert len(tags) == len(requests), f"{len(tags)} tags logged for {len(requests)} tag requests"
        for request, tag in zip(requests, tags):
            request["tag"] = tag

    def protected_model(self, number):
        """Expected DAC beats, the fire samples per segment and the path results."""
        self.fill_tags(number)
        ant = self.ants[number]
        commits = self.commits_of(number)
        beats = []
        fires = []
        results = []
        fault = False
        for position, segment in enumerate(ant.segments):
            stop = ant.count if segment.stop is None else segment.stop
            words = ant.words[segment.start:stop]
            tuser = ant.tuser[segment.start:stop]
            clears = [count - segment.start - self.latency for count in self.clears[number]
                      if segment.start <= count <= stop]
            protection = hm.Protection(fault, clears, stop=len(words) - self.latency)
            path = hm.TxPath(self.num_lut, pulses=self.model_pulses(number, segment.pulses),
                             luts=self.model_luts(number, segment.luts))
            result = path.run(words, tuser, commits[position], group=segment.group, bank=segment.bank,
                              protection=protection)
            fault = path.output.fault
            fires.append(list(path.output.fires))
            results.append((result, path))
            beats += [int(beat) for beat in result.dac_beats(self.latency, len(words))]
        return beats, fires, results, commits


def dac_power(beats):
    i_part, q_part = hm.beat_parts(beats)
    return hm.sample_power(i_part, q_part)


def zero_after_fire(beats, fire, until):
    """Problems with the DAC samples from ZERO_WITHIN samples after a fire up to sample until."""
    power = dac_power(beats)
    loud = np.nonzero(power[fire + ZERO_WITHIN:until])[0]
    if len(loud):
        return [f"DAC sample {fire + ZERO_WITHIN + int(loud[0])} is not zero, {ZERO_WITHIN} samples "
                f"after the fire on sample {fire}"]
    return []


def test_shutdown_fault_and_restart(sim):
    """Fire, ramp to zero, sticky fault through a path reset, refused clear, restart."""
    bench = ProtBench(sim, "ovp", num_samples=9000, seed=41)
    ant = bench.num_ant - 1
    latency = bench.latency
    first_fire = 1000
    second_fire = 6200
    bench.burst(ant, first_fire, 4)
    bench.burst(ant, second_fire, 4)
    bench.ants[ant].tuser[7400] = True

    # no commit lands while the forced token of the reset is in flight
    bench.step(ant, bench.latency + 10)
    bench.commit(ant, out_ctrl=0, out_ramp=32, ovp_thresh=THRESH, ovp_ctrl=2)
    bench.check_fault(ant, 0)
    bench.goto(ant, first_fire + latency + 200)
    bench.drain(ant)
    bench.check_fault(ant, 1)
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 1)
    bench.apb_r(regs.REG_IRQ_PENDING, 0)

    # an unmute commit in flight: the clear is refused and the output stays zero
    bench.shadow(ant, out_ctrl=0, trim=regs.trim_word(0x3C00, 0x0400))
    bench.request(ant)
    bench.step(ant, 1)
    bench.clear_fault(ant, refused=True)
    bench.check_fault(ant, 1)
    bench.step(ant, latency + 8)
    bench.wait_idle(ant)
    bench.drain(ant)

    # the fault survives a path reset, and a commit after it cannot unmute
    bench.soft_reset(ant)
    bench.check_fault(ant, 1)
    bench.release(ant)
    bench.step(ant, latency + 200)
    bench.drain(ant)
    bench.check_fault(ant, 1)
    bench.commit(ant, out_ctrl=0, out_ramp=48)
    bench.step(ant, 200)
    bench.drain(ant)
    bench.check_fault(ant, 1)

    # clear, stay muted, then unmute with a commit
    bench.clear_fault(ant)
    bench.check_fault(ant, 0)
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 1)
    bench.apb_w(regs.REG_IRQ_STATUS, 1 << (regs.IRQ_OVP_LSB + ant))
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 0)
    bench.step(ant, 300)
    bench.drain(ant)
    unmute_at = bench.ants[ant].count
    bench.commit(ant, out_ctrl=0, out_ramp=48)
    bench.step(ant, 400)

    # a second fire, then a pending symbol commit is no obstacle to the clear
    bench.goto(ant, second_fire + latency + 200)
    bench.drain(ant)
    bench.check_fault(ant, 1)
    bench.check_irq(ant, regs.IRQ_OVP_LSB, 1)
    bench.shadow(ant, trim=regs.trim_word(0x3800, 0))
    pending = bench.request(ant, mode=regs.MODE_SYMBOL)
    bench.check_status(ant, 1, db.STATUS_BUSY)
    bench.clear_fault(ant)
    bench.check_fault(ant, 0)
    bench.goto(ant, 7400 + 1)
    bench.land(ant, pending)
    bench.step(ant, latency + 300)
    bench.drain(ant)
    bench.check_epoch(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, fires, _, _ = bench.protected_model(ant)
    seen = result.dac_beats(ant)
    problems = []
    report = bench.compare(ant, expected)
    if report:
        problems.append(report)

    segment = bench.ants[ant].segments[1].start
    assert fires[0] and len(fires[0]) == 1, f"the model fires on samples {fires[0]} before the path reset"
    assert len(fires[1]) == 1, f"the model fires on samples {fires[1]} after the path reset"
    fire = 2 * latency + fires[0][0]
    second = 2 * (segment + latency) + fires[1][0]
    assert first_fire <= fires[0][0] // 2 < first_fire + 4
    problems += zero_after_fire(seen, fire, 2 * segment)
    problems += zero_after_fire(seen, 2 * segment, 2 * (unmute_at + latency))
    problems += zero_after_fire(seen, second, 2 * (7400 + latency))
    if not np.any(dac_power(seen[unmute_at + latency:unmute_at + latency + 100])):
        problems.append("no unmute ramp after the clear and the commit")
    assert not problems, "\n".join(problems)


# commits around the firing sample: (mode, kind, token pair minus fire pair)
NEAR_FIRE = [
    ("tag", "flip", -1), ("tag", "unmute", 0), ("tag", "flip", 1),
    ("symbol", "unmute", -1), ("symbol", "flip", 0), ("symbol", "unmute", 1),
    ("sample", "flip", -1), ("sample", "unmute", 0), ("sample", "flip", 1),
    ("sample", "unmute", 10), ("sample", "unmute", 20),
]
# commits accepted while the firing pair reaches the output: landing minus (fire + L)
AT_INGRESS = [-6, -4, -2, 0]
CYCLE = 1600


def test_commit_on_firing_sample(sim):
    """A commit due on the firing sample lands whole, and the output still reaches zero."""
    plans = [(mode, kind, offset) for mode, kind, offset in NEAR_FIRE]
    plans += [("sample", "unmute" if index % 2 else "flip", None, offset) for index, offset in enumerate(AT_INGRESS)]
    count = 600 + CYCLE * len(plans) + 800
    bench = ProtBench(sim, "ovp_commit", num_samples=count, seed=43)
    ant = bench.num_ant - 1
    latency = bench.latency
    trims = [regs.trim_word(0x4000, 0), regs.trim_word(0x3C00, -0x0300)]

    bench.step(ant, bench.latency + 10)
    bench.commit(ant, out_ctrl=0, out_ramp=32, ovp_thresh=THRESH, ovp_ctrl=0)
    fires = []
    landings = []
    for number, plan in enumerate(plans):
        fire = 600 + CYCLE * number + latency + 200
        if len(plan) == 3:
            mode, kind, offset = plan
            landing = fire + offset
        else:
            mode, kind, _, offset = plan
            landing = fire + latency + offset
        fires.append(fire)
        landings.append(landing)
        bench.burst(ant, fire)
        fields = {"out_ctrl": 0, "trim": trims[number % 2]}
        flip = kind == "flip"

        if mode == "symbol":
            bench.ants[ant].tuser[landing] = True
            bench.goto(ant, landing - 60)
            bench.shadow(ant, **fields)
            request = bench.request(ant, mode=regs.MODE_SYMBOL, flip=flip)
            bench.goto(ant, landing + 1)
            bench.land(ant, request)
        elif mode == "tag":
            bench.goto(ant, landing)
            bench.shadow(ant, **fields)
            bench.line(f"tag_rel {ant} {TAG_LEAD}")
            request = bench.request(ant, mode=regs.MODE_TAG, flip=flip)
            bench.line(f"wait {TAG_LEAD}")
            bench.step(ant, 1)
            bench.land(ant, request)
        else:
            bench.goto(ant, landing)
            bench.shadow(ant, **fields)
            bench.request(ant, flip=flip)
            bench.step(ant, 1)

        # the commit is whole: epoch, active group and bank
        bench.check_epoch(ant)
        bench.check_active(ant, regs.TRIM)
        bench.check_bank(ant)
        bench.goto(ant, max(fire, landing) + latency + 120)
        bench.wait_idle(ant)
        bench.drain(ant)
        bench.check_fault(ant, 1)
        bench.check_irq(ant, regs.IRQ_OVP_LSB, 1)
        bench.apb_w(regs.REG_IRQ_STATUS, 1 << (regs.IRQ_OVP_LSB + ant))

        # restart for the next round
        bench.clear_fault(ant)
        bench.check_fault(ant, 0)
        bench.commit(ant, out_ctrl=0, out_ramp=32)
    bench.goto(ant, len(bench.ants[ant].words) - 1)
    bench.drain(ant)

    result = bench.run()
    assert result.passed, result.summary()
    expected, model_fires, _, commits = bench.protected_model(ant)
    seen = result.dac_beats(ant)
    problems = []
    report = bench.compare(ant, expected)
    if report:
        problems.append(report)

    landed = {commit.index for commit in commits[0]}
    fired_pairs = [sample // 2 for sample in model_fires[0]]
    if fired_pairs != fires:
        problems.append(f"the model fires on pairs {fired_pairs}, the stimulus places fires on {fires}")
    for plan, fire, landing in zip(plans, fires, landings):
        if landing not in landed:
            problems.append(f"{plan}: no commit landed on sample {landing}")
        problems += [f"{plan}: {text}" for text in zero_after_fire(seen, 2 * (fire + latency), 2 * (fire + latency) + 600)]
    assert not problems, "\n".join(problems)
