"""Observation of an antenna that shuts down on overpower."""

import numpy as np

import hdfe_model as hm
import hdfe_model_regs as regs
import hdfe_model_run as mrun
import ofdm

SYMBOL = 1024
SLOT = 14 * SYMBOL
FULL_POWER = 1 << 30
BIG = 31130
REG_OBS_CTRL = 0x0400
REG_OBS_SETTLE = 0x0404
REG_OBS_STATUS = 0x0408
REG_CAP_TAG = 0x040C
REG_CAP_REASON = 0x0418
REG_CAP_DONE = 0x041C
REG_CAP_DISCARDS = 0x0420
REG_TDD_CTRL = 0x0424
REG_TDD_T0_LO = 0x0428
REG_TDD_T0_HI = 0x042C
REG_DL_PATTERN = 0x0500
ANT_OBS_CTRL = 0x118
OBS_SINGLE = 1 << 1
STATUS_RUN = 1 << 0
REASON_QUIET = 2
COUNT = 36000
REQUEST_AT = 6000
BURST_AT = REQUEST_AT + 3000


def test_shut_antenna_not_observed(sim, hdfe_build):
    """A capture of an antenna that shuts down is discarded with reason 2, and the schedule skips it."""
    folder = sim.folder / "files"
    folder.mkdir(parents=True, exist_ok=True)
    tuser = (np.arange(COUNT) % SYMBOL) == 0
    stim = {}
    words = {}
    for ant in (0, 1):
        words[ant] = ofdm.random_words(COUNT, seed=60 + ant, rms=0.1)
        stim[ant] = folder / f"stim{ant}.txt"
    for offset in range(4):
        words[0][BURST_AT + offset] = int(hm.join_words(BIG, 0))
    for ant in (0, 1):
        ofdm.write_stim(stim[ant], words[ant], tuser)
    rng = np.random.default_rng(61)
    (folder / "obs.txt").write_text("".join(f"{int(beat):016x}\n" for beat in rng.integers(0, 1 << 63, 256)))

    lines = []
    apb_w = lambda address, value, err=0: lines.append(f"apb_w 0x{address:04x} 0x{value & 0xFFFFFFFF:08x} {err}")  # noqa: E731
    apb_r = lambda address, value, mask: lines.append(f"apb_r 0x{address:04x} 0x{value:08x} 0x{mask:08x}")  # noqa: E731
    lines.append("wait_acc 0 600")
    for ant in (0, 1):
        apb_w(regs.shadow_reg(ant, regs.OUT_CTRL), 0)
        apb_w(regs.shadow_reg(ant, regs.OVP_THRESH), FULL_POWER // 2)
        apb_w(regs.shadow_reg(ant, regs.OVP_CTRL), 2)
        apb_w(regs.ant_reg(ant, regs.ANT_COMMIT_CTRL), regs.commit_word(regs.MODE_SAMPLE))
    apb_w(REG_TDD_CTRL, 1)
    apb_w(REG_DL_PATTERN, 0x3FFF)
    apb_w(REG_TDD_T0_LO, 0)
    apb_w(REG_TDD_T0_HI, 0)
    apb_w(REG_OBS_SETTLE, 16)
    apb_w(regs.ant_reg(0, ANT_OBS_CTRL), 1)
    lines.append(f"slot_sync 0 {SLOT} 4 {3 * SYMBOL}")

    # a capture of antenna 0 runs when it shuts down
    lines.append(f"wait_acc 0 {REQUEST_AT}")
    apb_w(REG_OBS_CTRL, OBS_SINGLE)
    lines.append(f"apb_poll 0x{REG_OBS_STATUS:04x} 1 1 3000")
    lines.append(f"wait_acc 0 {BURST_AT + 700}")
    apb_r(regs.ant_reg(0, regs.ANT_OVP_STATUS), 1, 1)
    apb_r(REG_OBS_STATUS, 0, STATUS_RUN)
    apb_r(REG_CAP_DISCARDS, 1, 0xFFFFFFFF)
    apb_r(REG_CAP_REASON, REASON_QUIET, 0xF)
    apb_r(REG_CAP_DONE, 0, 0xFFFFFFFF)
    apb_r(regs.REG_IRQ_STATUS, (1 << regs.IRQ_CAP_DISCARD) | (1 << regs.IRQ_OVP_LSB),
          (1 << regs.IRQ_CAP_DISCARD) | (1 << regs.IRQ_CAP_DONE) | (0xF << regs.IRQ_OVP_LSB))

    # the pending request goes to antenna 1 once it is enabled, and so does the next one
    lines.append("wait 2000")
    apb_r(REG_CAP_DISCARDS, 1, 0xFFFFFFFF)
    apb_w(regs.ant_reg(1, ANT_OBS_CTRL), 1)
    lines.append(f"apb_poll 0x{REG_CAP_DONE:04x} 1 0xffffffff 12000")
    lines.append(f"apb_log 0x{REG_CAP_TAG:04x}")
    apb_w(REG_OBS_CTRL, OBS_SINGLE)
    lines.append(f"apb_poll 0x{REG_CAP_DONE:04x} 2 0xffffffff 12000")
    lines.append(f"apb_log 0x{REG_CAP_TAG:04x}")
    apb_r(REG_CAP_DISCARDS, 1, 0xFFFFFFFF)
    apb_r(regs.ant_reg(0, regs.ANT_OVP_STATUS), 1, 1)
    lines.append(f"wait_acc 0 {COUNT}")
    lines.append(f"wait_dac 0 {COUNT}")

    result = sim.run(script=lines, stim=stim, acc=[0, 1], dac=[0],
                     plusargs=["+RUN=3", "+AXIGAP=0", "+AXIBP=0", f"+OBS={folder / 'obs.txt'}", "+OBSLOOP"],
                     watchdog=3 * COUNT)
    assert result.passed, result.summary()
    tags = [int(event.fields[1], 16) for event in result.events("apb_r")]
    assert [tag & 3 for tag in tags] == [1, 1], f"captured antennas {[tag & 3 for tag in tags]}"

    # antenna 0 against the model, shutdown included
    commits = [event for event in result.events("apb_w")
               if int(event.fields[0], 16) == regs.ant_reg(0, regs.ANT_COMMIT_CTRL)]
    group = regs.make_group(hdfe_build, out_ctrl=0, ovp_thresh=FULL_POWER // 2, ovp_ctrl=2)
    path = hm.TxPath(sim.params["NUM_LUT"])
    model = path.run(words[0], tuser, [hm.Commit(commits[0].accepted[0], group)])
    latency = mrun.spec_latency()
    assert len(path.output.fires) == 1 and path.output.fires[0] // 2 in range(BURST_AT, BURST_AT + 4)
    report = mrun.compare_beats(result.dac_beats(0), model.dac_beats(latency, COUNT), "antenna 0")
    assert not report, report
