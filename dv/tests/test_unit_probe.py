from pathlib import Path

import numpy as np
import pytest

import unit_bench as ub

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "probe"
UNOPTIMIZED = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0", "-j", "1"]

# commit engine with a scripted register side and a path of fixed latency

LATENCY = 8
COMMIT_BENCH = "build/probe/tb_commit_probe.sv"
COMMIT_SOURCES = ["rtl/hdfe_commit_engine.v", "rtl/check/hdfe_commit_check.sv", COMMIT_BENCH]

COMMIT_TB = """\
module tb_commit_probe;

  localparam int LATENCY = %(latency)d;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        path_rst_n;
  logic [63:0] time_count;
  logic        req_valid;
  logic [ 1:0] req_mode;
  logic        req_flip;
  logic [63:0] req_tag;
  logic        req_cancel;
  logic        adapt_en_req;
  logic        eng_idle;
  logic        eng_flip_req;
  logic [31:0] eng_flip_epoch;
  logic        eng_flip_bank;
  logic        accept;
  logic        accept_sos;
  logic        exit_tok;
  logic        exit_flip;
  logic        lut_busy;

  wire         eng_flip_done;
  wire         eng_flip_refused;
  wire         land_tok;
  wire         land_flip;
  wire         land_copy;
  wire         act_bank;
  wire         eng_owner;
  wire         sw_busy;
  wire         sw_flip_busy;
  wire  [31:0] epoch;
  wire  [31:0] commit_status;
  wire         ev_reject;
  wire         ev_landed;
  wire         ev_flipref;

  hdfe_commit_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .path_rst_n(path_rst_n),
      .time_count(time_count),
      .req_valid(req_valid),
      .req_mode(req_mode),
      .req_flip(req_flip),
      .req_tag(req_tag),
      .req_cancel(req_cancel),
      .adapt_en_req(adapt_en_req),
      .eng_idle(eng_idle),
      .eng_flip_req(eng_flip_req),
      .eng_flip_epoch(eng_flip_epoch),
      .eng_flip_bank(eng_flip_bank),
      .eng_flip_done(eng_flip_done),
      .eng_flip_refused(eng_flip_refused),
      .accept(accept),
      .accept_sos(accept_sos),
      .land_tok(land_tok),
      .land_flip(land_flip),
      .exit_tok(exit_tok),
      .exit_flip(exit_flip),
      .lut_busy(lut_busy),
      .land_copy(land_copy),
      .act_bank(act_bank),
      .eng_owner(eng_owner),
      .sw_busy(sw_busy),
      .sw_flip_busy(sw_flip_busy),
      .epoch(epoch),
      .commit_status(commit_status),
      .ev_reject(ev_reject),
      .ev_landed(ev_landed),
      .ev_flipref(ev_flipref)
  );

  always #5 clk = ~clk;

  // marked samples in the path
  int          exit_at[$];
  logic [1:0]  exit_bits[$];
  logic        force_pending;
  logic        marked_tok;
  logic        marked_flip;
  logic        popped;

  int          stim;
  int          trace;
  int          cycle;
  logic [31:0] ctrl;
  logic [63:0] stim_time;
  logic [63:0] stim_tag;
  string       dir;

  initial begin
    if (!$value$plusargs("dir=%%s", dir)) $fatal(1, "no +dir");
    stim = $fopen({dir, "/stim.txt"}, "r");
    trace = $fopen({dir, "/trace.txt"}, "w");
    cycle = 0;
    force_pending = 1'b1;
    @(negedge clk);
    while ($fscanf(stim, "%%h %%h %%h\\n", ctrl, stim_time, stim_tag) == 3) begin
      rst_n        = ctrl[0];
      path_rst_n   = ctrl[1];
      accept       = ctrl[2];
      accept_sos   = 1'b0;
      req_valid    = ctrl[4];
      req_mode     = ctrl[6:5];
      req_flip     = ctrl[7];
      req_cancel   = ctrl[8];
      adapt_en_req = ctrl[9];
      eng_idle     = ctrl[10];
      eng_flip_req = ctrl[11];
      lut_busy     = ctrl[12];
      time_count   = stim_time;
      req_tag      = stim_tag;
      popped       = 1'b0;
      exit_tok     = 1'b0;
      exit_flip    = 1'b0;
      if (exit_at.size() > 0 && exit_at[0] == cycle) begin
        {exit_tok, exit_flip} = exit_bits[0];
        popped = 1'b1;
      end
      #1;
      // engine flips carry the epoch and bank that the engine shows in this cycle
      eng_flip_epoch = epoch;
      eng_flip_bank  = act_bank;
      #2;
      marked_tok  = land_tok;
      marked_flip = land_flip;
      $fdisplay(trace, "%%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d %%0d",
                cycle, land_tok, land_flip, land_copy, eng_flip_done, eng_flip_refused, ev_reject,
                ev_landed, ev_flipref, act_bank, eng_owner, sw_busy, sw_flip_busy, epoch,
                commit_status, exit_tok);
      @(posedge clk);
      if (popped) begin
        void'(exit_at.pop_front());
        void'(exit_bits.pop_front());
      end
      if (!rst_n || !path_rst_n) begin
        exit_at.delete();
        exit_bits.delete();
        force_pending = 1'b1;
      end else if (accept) begin
        if (force_pending || marked_tok || marked_flip) begin
          exit_at.push_back(cycle + LATENCY);
          exit_bits.push_back({force_pending | marked_tok, force_pending | marked_flip});
        end
        force_pending = 1'b0;
      end
      @(negedge clk);
      cycle++;
    end
    $fclose(trace);
    $display("PROBE DONE %%0d cycles", cycle);
    $finish;
  end

endmodule
""" % {"latency": LATENCY}

FIELDS = ["cycle", "land_tok", "land_flip", "land_copy", "done", "refused", "reject", "landed", "flipref",
          "bank", "owner", "sw_busy", "sw_flip_busy", "epoch", "status", "exit_tok"]

# COMMIT_STATUS bits and modes
PENDING, ENG_PENDING, ENG_FLIGHT, FLIP_BUSY = 0, 2, 3, 6
TAG, SAMPLE = 0, 2


@pytest.fixture(scope="module")
def commit_bench():
    path = ROOT / COMMIT_BENCH
    path.parent.mkdir(parents=True, exist_ok=True)
    if not path.exists() or path.read_text() != COMMIT_TB:
        path.write_text(COMMIT_TB)
    options = ["--timescale", "1ns/1ps"] + UNOPTIMIZED
    return ub.build(BUILD / "commit_obj", "tb_commit_probe", COMMIT_SOURCES, options,
                    what="the commit engine probe")


class Script:
    """Inputs of the engine cycle by cycle: levels that hold and pulses of one cycle."""

    def __init__(self):
        self.rows = []
        self.time = (1 << 32) - 48
        self.level = {"rst_n": 1, "path_rst_n": 1, "accept": 0, "adapt_en_req": 0, "eng_idle": 1,
                      "lut_busy": 0}

    @property
    def cycle(self):
        return len(self.rows)

    def hold(self, **levels):
        self.level.update(levels)

    def step(self, count=1, advance=1, request=None, cancel=0, engine_flip=0):
        """Cycles from now on, the first with the pulses given; returns the first cycle's index."""
        first = self.cycle
        for index in range(count):
            self.time = (self.time + (advance if index == 0 else 1)) % (1 << 64)
            level = self.level
            mode, flip, tag = request if request is not None and index == 0 else (0, 0, 0)
            ctrl = (level["rst_n"] | level["path_rst_n"] << 1 | level["accept"] << 2
                    | level["adapt_en_req"] << 9 | level["eng_idle"] << 10 | level["lut_busy"] << 12)
            if index == 0:
                ctrl |= (request is not None) << 4 | mode << 5 | flip << 7 | cancel << 8
                ctrl |= engine_flip << 11
            self.rows.append((ctrl, self.time, tag % (1 << 64)))
        return first

    def now(self):
        """Time count of the next cycle."""
        return (self.time + 1) % (1 << 64)

    def reset(self):
        """Hardware reset, release of the path and the forced sample run out."""
        self.hold(rst_n=0, path_rst_n=0, accept=0, adapt_en_req=0, eng_idle=1, lut_busy=0)
        self.step(3)
        self.hold(rst_n=1)
        self.step(2)
        self.hold(path_rst_n=1, accept=1)
        self.step()
        self.hold(accept=0)
        self.step(LATENCY + 4)

    def take_banks(self):
        self.hold(adapt_en_req=1)
        self.step(3)

    def write(self, directory):
        directory.mkdir(parents=True, exist_ok=True)
        text = "".join(f"{ctrl:x} {time:x} {tag:x}\n" for ctrl, time, tag in self.rows)
        (directory / "stim.txt").write_text(text)


def run_commit(binary, script, name):
    directory = BUILD / name
    script.write(directory)
    code, log = ub.run(binary, directory, [f"+dir={directory}"], 1)
    ub.expect_pass(code, log, "PROBE DONE", forbidden=("Assertion failed", "%Error"))
    lines = (directory / "trace.txt").read_text().splitlines()
    rows = [dict(zip(FIELDS, map(int, line.split()))) for line in lines]
    assert len(rows) == script.cycle
    return rows


def bit(row, index):
    return (row["status"] >> index) & 1


def pulses(rows, field, first=0):
    return [row["cycle"] for row in rows[first:] if row[field]]


def check_one_pulse(rows, field, cycle, first):
    """Exactly one pulse of field from cycle first on, in the cycle of its event or the next."""
    seen = pulses(rows, field, first)
    assert len(seen) == 1 and cycle <= seen[0] <= cycle + 1, f"{field} in cycles {seen}, event in cycle {cycle}"


def check_level(rows, name, value, cycles):
    """A trace field, or a COMMIT_STATUS bit given as (label, bit), equal to value in every cycle given."""
    if isinstance(name, tuple):
        label, index = name
        wrong = [c for c in cycles if bit(rows[c], index) != value]
    else:
        label = name
        wrong = [c for c in cycles if rows[c][name] != value]
    assert not wrong, f"{label} not {value} in cycles {wrong[:8]}"


def check_quiet(rows, first, last):
    """Nothing lands and neither bank nor epoch moves from cycle first to cycle last."""
    for field in ("land_tok", "land_flip", "land_copy", "done", "landed"):
        seen = pulses(rows[:last + 1], field, first)
        assert not seen, f"{field} in cycles {seen}"
    for field in ("bank", "epoch"):
        values = {rows[c][field] for c in range(first, last + 1)}
        assert len(values) == 1, f"{field} moved to {sorted(values)}"


@pytest.mark.parametrize("advance", [1 + 6, 1 - 3, 0], ids=["forward", "back", "hold"])
def test_probe_cancel_at_reject(commit_bench, advance):
    """CANCEL in the cycle in which a time-count step rejects an armed tag: the reject stands."""
    script = Script()
    script.reset()
    script.hold(accept=1)
    request = script.step(request=(TAG, 0, script.now() + 30))
    script.step(9)
    jump = script.step(advance=advance, cancel=1)
    script.step(40)
    rows = run_commit(commit_bench, script, f"cancel_reject_{advance}")

    check_level(rows, ("pending", PENDING), 1, range(request + 1, jump + 1))
    check_one_pulse(rows, "reject", jump, request)
    check_quiet(rows, request, script.cycle - 1)
    check_level(rows, ("pending", PENDING), 0, range(jump + 2, script.cycle))
    check_level(rows, "sw_busy", 0, range(jump + 2, script.cycle))


@pytest.mark.parametrize("phase", ["request", "pending", "landed"])
def test_probe_engine_flip_at_handover(commit_bench, phase):
    """Engine flip against the cycle in which ADAPT_CTRL bit 0 hands the banks back to software."""
    script = Script()
    script.reset()
    script.take_banks()
    start = script.cycle
    if phase == "request":
        script.hold(adapt_en_req=0)
        handover = script.step(engine_flip=1)
        script.hold(accept=1)
        script.step(20)
    elif phase == "pending":
        request = script.step(engine_flip=1)
        script.step(2)
        script.hold(adapt_en_req=0, accept=1)
        handover = script.step()
        script.step(20)
    else:
        request = script.step(engine_flip=1)
        script.step()
        script.hold(accept=1)
        landing = script.step()
        script.hold(adapt_en_req=0)
        script.step(LATENCY + 12)
    rows = run_commit(commit_bench, script, f"handover_{phase}")

    check_level(rows, "owner", 1, range(start - 1, start + 1))
    if phase == "landed":
        exit_cycle = landing + LATENCY
        assert pulses(rows, "land_flip", start) == [landing]
        check_one_pulse(rows, "done", landing, start)
        assert not pulses(rows, "refused", start) and not pulses(rows, "flipref", start)
        assert rows[landing + 1]["bank"] != rows[landing]["bank"]
        assert rows[landing + 1]["epoch"] == (rows[landing]["epoch"] + 1) % (1 << 32)
        check_level(rows, ("engine flight", ENG_FLIGHT), 1, range(landing + 1, exit_cycle + 1))
        check_level(rows, ("engine flight", ENG_FLIGHT), 0, range(exit_cycle + 1, script.cycle))
        check_level(rows, "owner", 1, range(request, exit_cycle + 2))
        check_level(rows, "owner", 0, range(exit_cycle + 2, script.cycle))
        return
    if phase == "pending":
        check_level(rows, ("engine pending", ENG_PENDING), 1, range(request + 1, handover + 1))
        assert not pulses(rows[:handover], "refused", start)
    check_one_pulse(rows, "refused", handover, start)
    check_one_pulse(rows, "flipref", handover, start)
    check_quiet(rows, start, script.cycle - 1)
    check_level(rows, ("engine pending", ENG_PENDING), 0, range(handover + 1, script.cycle))
    check_level(rows, "owner", 1, range(start, handover + 1))
    check_level(rows, "owner", 0, range(handover + 1, script.cycle))


def test_probe_software_flip_at_grab(commit_bench):
    """Software request with FLIP in the cycle the engine would take the banks: the request wins."""
    script = Script()
    script.reset()
    script.hold(adapt_en_req=1, eng_idle=1)
    grab = script.step(request=(SAMPLE, 1, 0))
    script.step(3)
    script.hold(accept=1)
    landing = script.step()
    script.step(LATENCY + 12)
    rows = run_commit(commit_bench, script, "software_flip_at_grab")

    exit_cycle = landing + LATENCY
    check_level(rows, ("pending", PENDING), 1, range(grab + 1, landing + 1))
    check_level(rows, ("flip busy", FLIP_BUSY), 1, range(grab + 1, exit_cycle + 1))
    check_level(rows, ("flip busy", FLIP_BUSY), 0, range(exit_cycle + 1, script.cycle))
    assert pulses(rows, "land_tok", grab) == [landing] and pulses(rows, "land_flip", grab) == [landing]
    check_one_pulse(rows, "landed", landing, grab)
    assert rows[landing + 1]["bank"] != rows[landing]["bank"]
    assert rows[landing + 1]["epoch"] == (rows[landing]["epoch"] + 1) % (1 << 32)
    check_level(rows, "owner", 0, range(grab, exit_cycle + 2))
    check_level(rows, "owner", 1, range(exit_cycle + 2, script.cycle))


def test_probe_engine_flip_at_path_reset(commit_bench):
    """Engine flip requested in the first cycle of a path reset is taken, then refused on the forced sample."""
    script = Script()
    script.reset()
    script.take_banks()
    script.hold(path_rst_n=0, accept=0)
    reset = script.step(engine_flip=1)
    script.step(3)
    script.hold(path_rst_n=1, accept=1)
    forced = script.step()
    script.step(LATENCY + 8)
    rows = run_commit(commit_bench, script, "engine_flip_at_path_reset")

    check_level(rows, "owner", 1, range(reset - 1, script.cycle))
    assert rows[reset + 1]["epoch"] == (rows[reset]["epoch"] + 1) % (1 << 32), "path reset steps the epoch"
    check_level(rows, ("engine pending", ENG_PENDING), 1, range(reset + 1, forced + 1))
    assert not pulses(rows[:forced], "refused", reset - 1)
    check_one_pulse(rows, "refused", forced, reset - 1)
    check_one_pulse(rows, "flipref", forced, reset - 1)
    check_quiet(rows, reset + 1, script.cycle - 1)
    check_level(rows, ("engine pending", ENG_PENDING), 0, range(forced + 1, script.cycle))


def test_probe_engine_flip_meets_lut_write(commit_bench):
    """Engine flip due while the LUT port holds a write is refused; a later one lands."""
    script = Script()
    script.reset()
    script.take_banks()
    script.hold(lut_busy=1)
    request = script.step(engine_flip=1)
    script.step()
    script.hold(accept=1)
    meeting = script.step()
    script.step(4)
    script.hold(lut_busy=0)
    script.step(4)
    second = script.step(engine_flip=1)
    script.step(LATENCY + 6)
    rows = run_commit(commit_bench, script, "engine_flip_meets_lut_write")

    check_level(rows, ("engine pending", ENG_PENDING), 1, range(request + 1, meeting + 1))
    assert not pulses(rows[:meeting], "refused", request)
    check_one_pulse(rows, "refused", meeting, request)
    check_one_pulse(rows, "flipref", meeting, request)
    check_quiet(rows, request, second)
    check_level(rows, ("engine pending", ENG_PENDING), 0, range(meeting + 1, second + 1))

    assert pulses(rows, "land_flip", second) == [second + 1]
    check_one_pulse(rows, "done", second + 1, second)
    assert rows[second + 2]["bank"] != rows[second + 1]["bank"]


# LUT builder, events placed against its flip request

BUILDER_SOURCES = [
    "rtl/hdfe_fp_add.v",
    "rtl/hdfe_fp_mul.v",
    "rtl/hdfe_ram_1r1w.v",
    "rtl/hdfe_lut_builder_pow.v",
    "rtl/hdfe_lut_builder_dp.v",
    "rtl/hdfe_lut_builder.v",
    "rtl/check/hdfe_lut_builder_check.sv",
    "rtl/check/hdfe_builder_ready_check.sv",
    "dv/unit/builder/tb_builder.sv",
]
NUM_LUT, NUM_COEF = 8, 24
EVENTS = {"epoch": 0, "bank": 1, "abort": 3, "reset": 4}


@pytest.fixture(scope="module")
def builder_bench():
    options = ub.QUIET + [f"-DTB_NUM_LUT={NUM_LUT}", f"-DTB_NUM_COEF={NUM_COEF}"] + UNOPTIMIZED
    return ub.build(BUILD / "builder_obj", "tb_builder", BUILDER_SOURCES, options, what="the builder probe")


def run_builder(binary, name, **args):
    directory = BUILD / name
    directory.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    mirror = rng.integers(0, 1 << 32, 2 * 2 * 16 * 64, dtype=np.uint64)
    fields = [int(rng.integers(0, NUM_LUT)) | int(rng.integers(0, 8)) << 4 for _ in range(NUM_COEF)]
    coefs = (rng.standard_normal((64, 2)) * 0.05).astype(np.float32).view(np.uint32)
    (directory / "mirror.hex").write_text("".join(f"{int(word):08x}\n" for word in mirror))
    (directory / "map.hex").write_text("".join(f"{field:02x}\n" for field in fields))
    (directory / "coef.hex").write_text("".join(f"{int(im):08x}{int(re):08x}\n" for re, im in coefs))
    plusargs = [f"+dir={directory}"] + [f"+{key}={value}" for key, value in args.items()]
    code, log = ub.run(binary, directory, plusargs, 3)
    ub.expect_pass(code, log, "TB_BUILDER PASS", forbidden=("Assertion failed", "%Error"))
    status = dict(line.split() for line in (directory / "status.txt").read_text().splitlines())
    return {key: int(value) for key, value in status.items()}


@pytest.fixture(scope="module")
def flip_cycle(builder_bench):
    status = run_builder(builder_bench, "builder_reference")
    assert status["built"] == 1 and status["flip"] > 0 and status["flip"] == status["done"]
    return status["flip"]


BUILDER_EVENTS = [pytest.param(event, when, id=f"{event}-{when}")
                  for event in sorted(EVENTS) for when in ("at", "after")]


@pytest.mark.parametrize("event,when", BUILDER_EVENTS)
def test_probe_builder_event_at_flip(builder_bench, flip_cycle, event, when):
    """Epoch or bank change, abort or engine reset in the cycle of the flip request, or one cycle later."""
    # the bench acts at the end of cycle event_at, so the event shows from the next cycle
    event_at = flip_cycle - 1 if when == "at" else flip_cycle
    status = run_builder(builder_bench, f"builder_{event}_{when}", event_at=event_at, event_kind=EVENTS[event])
    assert status["wrong_ant"] == 0 and status["bad_reads"] == 0 and status["claim_gaps"] == 0
    assert status["busy"] == 0 and status["claim"] == 0
    if when == "after":
        assert status["flip"] == flip_cycle and status["done"] == flip_cycle
        if event in ("epoch", "bank"):
            assert (status["built"], status["stale"]) == (1, 0)
        return
    assert status["flip"] < 0, f"flip requested in cycle {status['flip']} with the {event} event in force"
    if event in ("epoch", "bank"):
        assert status["done"] >= 0
        assert (status["stale"], status["built"], status["saturated"]) == (1, 0, 0)
    else:
        assert status["done"] < 0, f"done pulsed in cycle {status['done']}"
