#!/usr/bin/env python3
"""Radar chain case generator"""

import argparse
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rdr_cycles  # noqa: E402
import rdr_float  # noqa: E402
import rdr_model as model  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

CTRL_RUN = model.CTRL_ENABLE | model.CTRL_PWR_EN
STATUS_MASK = 0x1F37
IDLE_MASK = 0x1003
IDLE_VALUE = 0x1000

FRAME_DEFAULTS = {
    "log2n": 6, "log2d": 4, "c": 2, "log2rb": 5, "cplx": 1, "tick": 0, "log2na": 3,
    "rmask": 0xFF, "dmask": None, "amask": 0,
    "map16": 0, "perchan": 0, "centre": 0, "shift": 6, "offset": -20,
    "thresh": 1024, "dir": 3, "mode": 0, "g": 1, "tcode": 1, "peak": 0, "maxdet": 64,
    # generator settings, not descriptor fields
    "targets": 3, "noise": 40, "amplitude": 3000, "window": "hann", "cal": "random",
    "layout": "chirp", "zeros": 0, "full_scale": 0, "map_gap": 16, "page_offset": None,
}


# Case files

def parse_value(text):
    try:
        return int(text, 0)
    except ValueError:
        return text


def read_case(name):
    path = os.path.join(CASE_DIR, name + ".txt")
    if not os.path.exists(path):
        raise SystemExit("gen_cases: no case file %s" % path)
    case = {"name": name, "frames": [], "title": ""}
    with open(path) as handle:
        for line in handle:
            text = line.split("#", 1)[0].strip()
            if line.startswith("#") and not case["title"]:
                case["title"] = line[1:].strip()
            if not text:
                continue
            words = text.split()
            if words[0] == "frame":
                frame = {}
                for item in words[1:]:
                    key, value = item.split("=", 1)
                    frame[key] = parse_value(value)
                case["frames"].append(frame)
            else:
                case[words[0]] = parse_value(words[1]) if len(words) == 2 else words[1:]
    return case


# Memory allocation and frame set-up

class Builder:
    def __init__(self, name):
        self.name = name
        self.seed = zlib.crc32(name.encode())
        self.rng = np.random.default_rng(self.seed)
        self.mem = model.Memory()
        self.script = []
        self.expect = []
        self.next_page = 0x00100000
        self.frames = []

    # memory

    def alloc(self, size, page_offset=None):
        if page_offset is None:
            page_offset = int(self.rng.integers(0, 64)) * 8
        addr = self.next_page + page_offset
        pages = (page_offset + size + 0xFFF) // 0x1000
        self.next_page += (pages + 1) * 0x1000
        return addr

    # script

    def line(self, text):
        self.script.append(text)

    def comment(self, text):
        self.script.append("# " + text)

    def write(self, offset, data):
        self.line("write %03x %x" % (offset, data & model.MASK32))

    def read(self, offset, expect, mask=model.MASK32):
        self.line("read %03x %08x %08x" % (offset, expect & mask, mask))

    def poll(self, offset, mask, value, timeout):
        self.line("poll %03x %x %x %d" % (offset, mask, value, timeout))

    def setup(self, ctrl=CTRL_RUN):
        self.write(model.REG_IRQ_ENABLE, 0xF)
        self.write(model.REG_CTRL, ctrl)

    def push(self, frame):
        self.write(model.REG_FRAME_ADDR, frame.desc_addr)
        self.write(model.REG_FRAME_PUSH, 1)

    def wait_done(self, count, timeout):
        self.poll(model.REG_FRAMES_DONE, model.MASK32, count, timeout)

    def wait_idle(self, timeout=20000):
        self.poll(model.REG_STATUS, IDLE_MASK, IDLE_VALUE, timeout)

    # expectations

    def region(self, addr, words, masks=None):
        self.expect.append("region %08x %d" % (addr & model.MASK32, len(words)))
        for i, word in enumerate(words):
            if masks is None or masks[i] == model.MASK64:
                self.expect.append("%016x" % word)
            else:
                self.expect.append("%016x %016x" % (word & masks[i], masks[i]))

    def once(self, addr, count):
        self.expect.append("once %08x %d" % (addr & model.MASK32, count))

    def never(self, addr, count):
        if count > 0:
            self.expect.append("never %08x %d" % (addr & model.MASK32, count))

    def write_files(self, out):
        os.makedirs(out, exist_ok=True)
        with open(os.path.join(out, "mem.hex"), "w") as handle:
            handle.write(mem_hex(self.mem))
        with open(os.path.join(out, "script.txt"), "w") as handle:
            handle.write("\n".join(self.script + ["end"]) + "\n")
        with open(os.path.join(out, "expect.txt"), "w") as handle:
            handle.write("\n".join(self.expect) + "\n")


def mem_hex(mem):
    lines = []
    previous = None
    for addr in sorted(mem.words):
        if previous is None or addr != previous + 8:
            lines.append("@%08x" % addr)
        lines.append("%016x" % mem.words[addr])
        previous = addr
    return "\n".join(lines) + "\n"


def window_table(kind, size, rng):
    x = np.arange(size)
    if kind == "flat":
        values = np.full(size, 32768)
    elif kind == "random":
        values = rng.integers(0, 65536, size)
    elif kind == "gain":
        values = np.full(size, 65535)
    else:
        values = np.round(32768 * (0.5 - 0.5 * np.cos(2 * np.pi * (x + 0.5) / size)))
    return np.clip(values, 0, 65535).astype(np.int64)


def default_dmask(log2d):
    """Scale every Doppler stage but the first two, so a target does not saturate."""
    return ((1 << log2d) - 1) & ~3


class Frame:
    """One frame's inputs in memory, its descriptor and its output regions."""

    def __init__(self, builder, params):
        self.params = dict(FRAME_DEFAULTS)
        self.params.update(params)
        p = self.params
        rng = builder.rng
        if p["dmask"] is None:
            p["dmask"] = default_dmask(p["log2d"])
        n, d_count, c_count = 1 << p["log2n"], 1 << p["log2d"], max(1, min(p["c"], 4))
        rb = 1 << p["log2rb"]
        na = 1 << min(max(p["log2na"], 3), 6)
        sample_bytes = 4 if p["cplx"] else 2
        chunk = n * sample_bytes
        self.chunk_bytes = chunk

        # ADC layout and samples
        if p["layout"] == "channel":
            chirp_pitch = chunk + 8
            chan_pitch = d_count * chirp_pitch + 64
            adc_size = c_count * chan_pitch
        else:
            chan_pitch = chunk + 8
            chirp_pitch = c_count * chan_pitch + 64
            adc_size = d_count * chirp_pitch
        self.targets = []
        if p.get("expect") is None:
            adc_addr = p.get("adc_base") or builder.alloc(adc_size, p["page_offset"])
            if not p["zeros"]:
                self.targets = self.make_targets(p, rb, d_count, na, rng)
            seed = int(rng.integers(0, 1 << 31))
            re, im = rdr_float.synth_adc(n, d_count, c_count, na, self.targets, p["noise"],
                                         p["cplx"], seed, bool(p["full_scale"]))
            if p["zeros"]:
                re, im = np.zeros_like(re), np.zeros_like(im)
            for k in range(d_count):
                for c in range(c_count):
                    addr = (adc_addr + k * chirp_pitch + c * chan_pitch) & model.MASK32
                    if p["cplx"]:
                        pair = np.empty(2 * n, dtype=np.int64)
                        pair[0::2], pair[1::2] = re[c, k], im[c, k]
                        builder.mem.write_int16(addr, pair)
                    else:
                        builder.mem.write_int16(addr, re[c, k])
        else:
            adc_addr = builder.alloc(64)

        # window tables and calibration
        rwin_addr = builder.alloc(2 * n)
        dwin_addr = builder.alloc(2 * d_count)
        builder.mem.write_int16(rwin_addr, window_table(p["window"], n, rng))
        builder.mem.write_int16(dwin_addr, window_table(p["window"], d_count, rng))
        cal = []
        for c in range(4):
            if p["cal"] == "unity":
                cal.append((32767, 0))
            else:
                phase = rng.uniform(-0.3, 0.3)
                gain = rng.uniform(0.8, 0.99)
                cal.append((int(round(32767 * gain * np.cos(phase))),
                            int(round(32767 * gain * np.sin(phase)))))

        # output regions
        pitch = 8 * d_count + p["map_gap"]
        map_addr = p.get("map_base") or builder.alloc(rb * pitch)
        det_addr = builder.alloc(8 * 260)
        stat_addr = builder.alloc(32)
        if p.get("stat_cross"):
            stat_addr = builder.alloc(0x1000, 0) + 0x1000 - 16
        desc_addr = builder.alloc(model.DESC_BYTES)

        fields = {
            "adc_addr": adc_addr, "chirp_pitch": chirp_pitch, "chan_pitch": chan_pitch,
            "rwin_addr": rwin_addr, "dwin_addr": dwin_addr, "map_addr": map_addr,
            "pitch": pitch, "det_addr": det_addr, "stat_addr": stat_addr,
        }
        for c in range(4):
            fields["cal%d" % c] = (cal[c][0] & 0xFFFF) | ((cal[c][1] & 0xFFFF) << 16)
        for key, value in p.items():
            if key in model.DESC_LAYOUT and key not in ("cal0", "cal1", "cal2", "cal3"):
                fields[key] = value
        for key in ("adc_addr", "chirp_pitch", "chan_pitch", "rwin_addr", "dwin_addr",
                    "map_addr", "pitch", "det_addr", "stat_addr"):
            if "bump_" + key in p:
                fields[key] = fields[key] + p["bump_" + key]
        words = model.encode_descriptor(fields)
        builder.mem.write_words32(desc_addr, words)
        builder.mem.write_words32(desc_addr + 72, [0xDEADBEEF, 0xDEADBEEF])
        self.desc_addr = desc_addr
        self.desc = model.decode_descriptor(words)
        self.check = model.check_descriptor(self.desc)
        if p.get("expect") is not None and self.check[0] != p["expect"]:
            raise SystemExit("gen_cases: frame expected to fail with %#x, model gives %#x"
                             % (p["expect"], self.check[0]))
        if p.get("expect") is None and self.check[0]:
            raise SystemExit("gen_cases: frame fails its check with %#x field %#x"
                             % self.check)
        self.result = None
        self.prediction = None
        self.number = None

    @staticmethod
    def make_targets(p, rb, d_count, na, rng):
        targets = []
        count = p["targets"]
        for _ in range(count):
            r = int(rng.integers(2, max(3, rb - 2)))
            d = int(rng.integers(0, d_count))
            b = int(rng.integers(0, na))
            amplitude = p["amplitude"] * rng.uniform(0.5, 1.0)
            targets.append(rdr_float.Target(r, d, b, amplitude))
        return targets

    def frontend_line(self, period):
        p = self.desc
        return "frontend %08x %x %x %d %d %d %d" % (p["adc_addr"], p["chirp_pitch"],
                                                   p["chan_pitch"], p["c"], self.chunk_bytes,
                                                   p["d"], period)


# Expectations of one frame

def expect_outputs(builder, frame, with_status=True, check_once=True):
    """Memory checks of a frame whose map rows and records were all written."""
    desc, result = frame.desc, frame.result
    d_count, pitch = desc["d"], desc["pitch"]
    for r, row in enumerate(result.map_rows):
        addr = (desc["map_addr"] + r * pitch) & model.MASK32
        builder.region(addr, row)
        if check_once:
            builder.once(addr, d_count)
        builder.never(addr + 8 * d_count, (pitch - 8 * d_count) // 8)
    written = len(result.records)
    if written:
        builder.region(desc["det_addr"], result.records)
        if check_once:
            builder.once(desc["det_addr"], written)
    builder.never(desc["det_addr"] + 8 * written, min(4, 260 - written))
    if with_status:
        status = result.status_words()
        words = [status[0] | (status[1] << 32), status[2] | (status[3] << 32)]
        builder.region(desc["stat_addr"], words)
        if check_once:
            builder.once(desc["stat_addr"], 4)
        cycles = frame.prediction.fields()
        builder.expect.append("status %08x %d %d %d %d %d" % ((desc["stat_addr"], frame.number)
                                                              + cycles))


def expect_nothing(builder, frame):
    """A frame that never started writes nothing at all."""
    desc = frame.desc
    for r in range(desc["rb"]):
        builder.never(desc["map_addr"] + r * desc["pitch"], desc["d"])
    builder.never(desc["det_addr"], max(1, min(desc["maxdet"], 256)))
    builder.never(desc["stat_addr"], 4)


def run_model(builder, chain, frame, tick_times=None):
    """Run the head frame on the chain model and attach cycle predictions."""
    result = chain.run_next()
    if result is None:
        raise SystemExit("gen_cases: frame %d did not complete in the model" % frame.number)
    frame.result = result
    frame.prediction = rdr_cycles.predict_result(result, tick_times)
    return result


def timeout_of(frames):
    total = 0
    for frame in frames:
        prediction = frame.prediction
        if prediction is None:
            prediction = rdr_cycles.predict(frame.desc, [])
        total += rdr_cycles.frame_timeout(prediction)
    return total


def new_frames(builder, case):
    frames = [Frame(builder, params) for params in case["frames"]]
    builder.frames = frames
    return frames


def log_desc(builder, frame):
    d = frame.desc
    builder.comment("frame at %08x: N %d D %d C %d RB %d NA %d cplx %d dir %d mode %d G %d T %d"
                    % (frame.desc_addr, d["n"], d["d"], d["c"], d["rb"], d["na"], d["cplx"],
                       d["dir"], d["mode"], d["g"], d["t"]))


# Scenarios

def scenario_frames(builder, case):
    """Every frame is pushed and completes."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    ctrl = CTRL_RUN if case.get("pwr_en", 1) else model.CTRL_ENABLE
    enable_last = case.get("enable_after_push", 0)
    builder.setup(model.CTRL_PWR_EN if enable_last else ctrl)
    for i, frame in enumerate(frames):
        log_desc(builder, frame)
        if i >= 2:
            builder.comment("push once the first frame has left the queue")
            builder.poll(model.REG_STATUS, 0x30, 0x10, 4000)
            run_model(builder, chain, frames[i - 2])
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
    if enable_last:
        builder.read(model.REG_STATUS, (min(len(frames), 2) << 4) | 1, 0x37)
        builder.write(model.REG_CTRL, ctrl)
    for frame in frames[max(0, len(frames) - 2):]:
        run_model(builder, chain, frame)
    if case.get("wait_irq", 0):
        builder.line("wait_irq %d" % timeout_of(frames[:1]))
    builder.wait_done(len(frames), timeout_of(frames))
    builder.wait_idle()
    builder.read(model.REG_IRQ_STATUS, chain.irq_status, 0xF)
    builder.read(model.REG_ERR_INFO, 0)
    builder.read(model.REG_STATUS, chain.status_idle(), STATUS_MASK)
    for frame in frames:
        expect_outputs(builder, frame)


def scenario_queue_full(builder, case):
    """Three pushes with the queue held: the third is refused."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    builder.setup(model.CTRL_PWR_EN)
    for i, frame in enumerate(frames[:3]):
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
        if i == 1:
            builder.read(model.REG_IRQ_STATUS, 0, 0xF)
    refused = frames[2]
    builder.comment("third push refused, queue kept")
    builder.read(model.REG_IRQ_STATUS, chain.irq_status, 0xF)
    builder.read(model.REG_STATUS, (2 << 4) | 1, 0x37)
    builder.write(model.REG_IRQ_STATUS, model.IRQ_PUSH)
    chain.clear_irq(model.IRQ_PUSH)
    builder.write(model.REG_CTRL, CTRL_RUN)
    for frame in frames[:2]:
        run_model(builder, chain, frame)
    builder.wait_done(2, timeout_of(frames[:2]))
    builder.wait_idle()
    builder.read(model.REG_IRQ_STATUS, chain.irq_status, 0xF)
    builder.read(model.REG_FRAMES_DONE, 2)
    for frame in frames[:2]:
        expect_outputs(builder, frame)
    expect_nothing(builder, refused)


def finish_error(builder, chain, timeout):
    """Wait for the error or abort to be reported and the drain to end."""
    bits = chain.irq_status & (model.IRQ_ERROR | model.IRQ_ABORT)
    builder.poll(model.REG_IRQ_STATUS, bits, bits, timeout)
    builder.wait_idle()
    builder.read(model.REG_IRQ_STATUS, chain.irq_status, 0xF)
    builder.read(model.REG_ERR_INFO, chain.err_info)
    builder.read(model.REG_STATUS, chain.status_idle(), STATUS_MASK)


def clear_and_check(builder, chain, frame):
    """Clear the error bits, confirm pushes are refused before and taken after."""
    builder.comment("a push before clearing is refused")
    builder.push(frame)
    builder.wait_idle()
    chain.push(frame.desc_addr)
    builder.read(model.REG_IRQ_STATUS, chain.irq_status, 0xF)
    builder.read(model.REG_FRAMES_DONE, chain.frames_done)
    builder.write(model.REG_IRQ_STATUS, 0xF)
    chain.clear_irq(0xF)
    builder.read(model.REG_STATUS, chain.status_idle(), STATUS_MASK)


def scenario_desc_error(builder, case):
    """The second of two queued frames fails its descriptor read or check."""
    frames = new_frames(builder, case)
    first, second, third = frames[0], frames[1], frames[2]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    read_error = case.get("read_error", 0)
    if read_error:
        builder.line("axi_err_addr rd %08x %08x" % (second.desc_addr,
                                                    second.desc_addr + model.DESC_BYTES - 1))
    for frame in (first, second):
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
    builder.comment("push a third frame once the first has started; it is discarded")
    builder.poll(model.REG_STATUS, 0x30, 0x10, 4000)
    run_model(builder, chain, first)
    builder.push(third)
    third.number = chain.push(third.desc_addr)
    chain.run_next(desc_read_error=bool(read_error))
    builder.wait_done(1, timeout_of([first]))
    finish_error(builder, chain, timeout_of([first]))
    builder.read(model.REG_FRAMES_DONE, 1)
    expect_outputs(builder, first)
    expect_nothing(builder, third)
    builder.never(second.desc["stat_addr"], 4)
    rerun_fresh(builder, chain, frames[3])


def rerun_fresh(builder, chain, frame, tick_times=None):
    """Clear the error and run one more frame, which must be bit-exact."""
    clear_and_check(builder, chain, frame)
    log_desc(builder, frame)
    builder.push(frame)
    frame.number = chain.push(frame.desc_addr)
    run_model(builder, chain, frame, tick_times)
    builder.wait_done(chain.frames_done, timeout_of([frame]))
    builder.wait_idle()
    builder.read(model.REG_IRQ_STATUS, model.IRQ_FRAME, 0xF)
    expect_outputs(builder, frame)


def scenario_first_read_error(builder, case):
    """A completes, then the first window table read of B fails."""
    frames = new_frames(builder, case)
    first, second = frames[0], frames[1]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    builder.line("axi_err_addr rd %08x %08x" % (second.desc["rwin_addr"],
                                                second.desc["rwin_addr"] + 7))
    for frame in (first, second):
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
    run_model(builder, chain, first)
    chain.fail_next(model.ERR_RD, model.PASS_WINDOW)
    builder.wait_done(1, timeout_of([first]))
    finish_error(builder, chain, timeout_of([first, second]))
    expect_outputs(builder, first)
    builder.never(second.desc["stat_addr"], 4)
    rerun_fresh(builder, chain, frames[2])


ERROR_WHERE = {
    # where: (AXI direction, pass of the error)
    "rwin": ("rd", model.PASS_WINDOW),
    "dwin": ("rd", model.PASS_WINDOW),
    "adc": ("rd", model.PASS_RANGE),
    "map": ("wr", model.PASS_DOPPLER),
    "map_last": ("wr", model.PASS_CFAR),
    "record": ("wr", model.PASS_CFAR),
    "status": ("wr", model.PASS_STATUS),
}


def error_range(frame, where):
    desc = frame.desc
    if where == "rwin":
        return desc["rwin_addr"], desc["rwin_addr"] + 7
    if where == "dwin":
        return desc["dwin_addr"], desc["dwin_addr"] + 7
    if where == "adc":
        addr = desc["adc_addr"] + 3 * desc["chirp_pitch"]
        return addr, addr + 7
    if where == "map":
        addr = desc["map_addr"] + 2 * desc["pitch"]
        return addr, addr + 8 * desc["d"] - 1
    if where == "map_last":
        addr = desc["map_addr"] + (desc["rb"] - 1) * desc["pitch"]
        return addr, addr + 8 * desc["d"] - 1
    if where == "record":
        return desc["det_addr"], desc["det_addr"] + 7
    return desc["stat_addr"], desc["stat_addr"] + 31


def scenario_fail(builder, case):
    """An AXI error or an abort in one pass, then a fresh frame."""
    frames = new_frames(builder, case)
    failing, fresh = frames[0], frames[1]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    event = case["event"]
    log_desc(builder, failing)
    failing_result = model.run_frame(failing.desc, builder.mem, 0)
    if event == "abort":
        pass_number = case["pass"]
        builder.push(failing)
        failing.number = chain.push(failing.desc_addr)
        builder.comment("abort once the frame is in pass %d" % pass_number)
        builder.poll(model.REG_STATUS, 0x700, pass_number << 8, timeout_of([failing]))
        if case.get("delay", 0):
            builder.line("wait %d" % case["delay"])
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
        chain.fail_next(model.ERR_ABORT, pass_number)
    else:
        where = case["where"]
        direction, pass_number = ERROR_WHERE[where]
        low, high = error_range(failing, where)
        builder.line("axi_err_addr %s %08x %08x" % (direction, low, high))
        builder.push(failing)
        failing.number = chain.push(failing.desc_addr)
        chain.fail_next(model.ERR_RD if direction == "rd" else model.ERR_WR, pass_number)
    finish_error(builder, chain, timeout_of([failing]))
    builder.read(model.REG_FRAMES_DONE, 0)
    # a status record already addressed when the abort arrives is still written
    if case.get("where") != "status" and pass_number != model.PASS_STATUS:
        builder.never(failing.desc["stat_addr"], 4)
    if case.get("where") == "status":
        # the map and every record have their responses before the status record goes out
        failing.result = failing_result
        expect_outputs(builder, failing, with_status=False)
    if pass_number <= model.PASS_RANGE:
        for r in range(failing.desc["rb"]):
            builder.never(failing.desc["map_addr"] + r * failing.desc["pitch"], failing.desc["d"])
    rerun_fresh(builder, chain, fresh)


def scenario_abort_idle(builder, case):
    """An abort with no frame running, optionally with a frame held in the queue."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    if case.get("queued", 0):
        builder.setup(model.CTRL_PWR_EN)
        held = frames.pop(0)
        builder.push(held)
        held.number = chain.push(held.desc_addr)
        expect_nothing(builder, held)
        builder.write(model.REG_CTRL, model.CTRL_PWR_EN | model.CTRL_ABORT)
    else:
        builder.setup()
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
    chain.abort_idle()
    builder.poll(model.REG_IRQ_STATUS, model.IRQ_ABORT, model.IRQ_ABORT, 8)
    builder.wait_idle()
    builder.read(model.REG_ERR_INFO, chain.err_info)
    builder.read(model.REG_STATUS, chain.status_idle(), STATUS_MASK)
    builder.write(model.REG_CTRL, CTRL_RUN)
    rerun_fresh(builder, chain, frames[0])


def tick_times_for(frame, period, offset=80):
    """Tick arrival of each chirp, relative to the frame's start."""
    return [(k + 1) * period - offset for k in range(frame.desc["d"])]


def scenario_tick(builder, case):
    """Frames whose chirps arrive slower than the range pass."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    period = case["period"]
    for i, frame in enumerate(frames):
        log_desc(builder, frame)
        builder.line(frame.frontend_line(period))
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
        chain.tick(frame.desc["d"])
        run_model(builder, chain, frame, tick_times_for(frame, period))
        builder.wait_done(i + 1, timeout_of([frame]) + frame.desc["d"] * period)
        builder.read(model.REG_CREDITS, chain.credits())
    builder.wait_idle()
    for frame in frames:
        expect_outputs(builder, frame)


def scenario_tick_fail(builder, case):
    """Abort or read error in the range pass with ticks running, then two late frames."""
    frames = new_frames(builder, case)
    failing = frames[0]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    period = case["period"]
    d_count = failing.desc["d"]
    log_desc(builder, failing)
    builder.line(failing.frontend_line(period))
    builder.push(failing)
    failing.number = chain.push(failing.desc_addr)
    taken = case["chirps"]
    if case["event"] == "abort":
        builder.poll(model.REG_STATUS, 0x700, 0x200, 2000)
        builder.line("wait %d" % (taken * period))
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
        code = model.ERR_ABORT
    else:
        addr = failing.desc["adc_addr"] + (taken - 1) * failing.desc["chirp_pitch"]
        builder.line("axi_err_addr rd %08x %08x" % (addr, addr + 7))
        code = model.ERR_RD
    chain.tick(taken)
    chain.fail_next(code, model.PASS_RANGE, credits_taken=taken)
    chain.tick(d_count - taken)
    bits = model.IRQ_ABORT if code == model.ERR_ABORT else model.IRQ_ERROR
    builder.poll(model.REG_IRQ_STATUS, bits, bits, (d_count + 2) * period)
    builder.wait_idle()
    builder.read(model.REG_ERR_INFO, chain.err_info)
    builder.comment("let the front end finish the failed frame's chirps")
    builder.line("wait %d" % ((d_count + 2) * period))
    builder.read(model.REG_CREDITS, chain.credits())
    builder.write(model.REG_IRQ_STATUS, 0xF)
    chain.clear_irq(0xF)
    for i, frame in enumerate(frames[1:3]):
        log_desc(builder, frame)
        builder.line(frame.frontend_line(period))
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
        chain.tick(frame.desc["d"])
        run_model(builder, chain, frame, tick_times_for(frame, period))
        builder.wait_done(i + 1, timeout_of([frame]) + frame.desc["d"] * period)
        builder.read(model.REG_CREDITS, chain.credits())
    builder.wait_idle()
    builder.never(failing.desc["stat_addr"], 4)
    for frame in frames[1:3]:
        expect_outputs(builder, frame)


def scenario_tick_debt(builder, case):
    """Credits kept for the next frame, cleared, and a debt paid by late ticks."""
    frames = new_frames(builder, case)
    failing, fresh = frames[0], frames[1]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    builder.comment("early ticks stay in COUNT until cleared")
    builder.line("ticks 3 10")
    builder.line("wait 60")
    chain.tick(3)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_CREDIT_CLR)
    chain.credit_clear()
    builder.read(model.REG_CREDITS, chain.credits())
    builder.comment("frame waits for its first credit and is aborted")
    builder.push(failing)
    failing.number = chain.push(failing.desc_addr)
    builder.poll(model.REG_STATUS, 0x700, 0x200, 2000)
    builder.line("wait 200")
    builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
    chain.fail_next(model.ERR_ABORT, model.PASS_RANGE, credits_taken=0)
    finish_error(builder, chain, 2000)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.comment("the failed frame's chirps arrive and pay the debt")
    d_count = failing.desc["d"]
    builder.line("ticks %d 20" % d_count)
    builder.line("wait %d" % (20 * d_count + 100))
    chain.tick(d_count)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.write(model.REG_IRQ_STATUS, 0xF)
    chain.clear_irq(0xF)
    period = case["period"]
    log_desc(builder, fresh)
    builder.line(fresh.frontend_line(period))
    builder.push(fresh)
    fresh.number = chain.push(fresh.desc_addr)
    chain.tick(fresh.desc["d"])
    run_model(builder, chain, fresh, tick_times_for(fresh, period))
    builder.wait_done(1, timeout_of([fresh]) + fresh.desc["d"] * period)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.never(failing.desc["stat_addr"], 4)
    expect_outputs(builder, fresh)


def scenario_tick_settle(builder, case):
    """Abort a frame while COUNT holds all its unused credits, then a fresh frame."""
    frames = new_frames(builder, case)
    failing, fresh = frames[0], frames[1]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    early = case["early"]
    builder.comment("ticks for more chirps than the frame has, before its push")
    builder.line("ticks %d 10" % early)
    builder.line("wait %d" % (10 * early + 40))
    chain.tick(early)
    builder.read(model.REG_CREDITS, chain.credits())
    log_desc(builder, failing)
    builder.push(failing)
    failing.number = chain.push(failing.desc_addr)
    builder.poll(model.REG_STATUS, 0x700, 0x200, 2000)
    builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
    builder.comment("every credit of the frame was in COUNT, so COUNT ends the same for any chirp reached")
    chain.fail_next(model.ERR_ABORT, model.PASS_RANGE, credits_taken=1)
    finish_error(builder, chain, 20000)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.write(model.REG_IRQ_STATUS, 0xF)
    chain.clear_irq(0xF)
    builder.comment("restart the front end, so the fresh frame waits for its own chirps")
    builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_CREDIT_CLR)
    chain.credit_clear()
    builder.read(model.REG_CREDITS, chain.credits())
    period = case["period"]
    log_desc(builder, fresh)
    builder.line(fresh.frontend_line(period))
    builder.push(fresh)
    fresh.number = chain.push(fresh.desc_addr)
    chain.tick(fresh.desc["d"])
    run_model(builder, chain, fresh, tick_times_for(fresh, period))
    builder.wait_done(1, timeout_of([fresh]) + fresh.desc["d"] * period)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.never(failing.desc["stat_addr"], 4)
    expect_outputs(builder, fresh)


def scenario_credit_overflow(builder, case):
    """Fill COUNT to 65,535, then one more tick with no frame (or one held in the queue),
    in a running frame, or in an abort drain."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    queued = case.get("queued", 0)
    builder.setup(model.CTRL_PWR_EN if queued else CTRL_RUN)
    if queued:
        builder.comment("one frame held in the queue with ENABLE clear")
        held = frames.pop(0)
        builder.push(held)
        held.number = chain.push(held.desc_addr)
        expect_nothing(builder, held)
    builder.line("ticks 65535 1")
    builder.line("wait 65600")
    chain.tick(65535)
    builder.read(model.REG_CREDITS, chain.credits())
    if case.get("abort_tick", 0):
        running = frames.pop(0)
        log_desc(builder, running)
        builder.push(running)
        running.number = chain.push(running.desc_addr)
        builder.poll(model.REG_STATUS, 0x700, model.PASS_RANGE << 8, timeout_of([running]))
        builder.line("wait 200")
        builder.comment("the overflowing tick lands in the abort drain and has no effect")
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
        builder.line("wait 2")
        builder.line("ticks 1 1")
        chain.fail_next(model.ERR_ABORT, model.PASS_RANGE)
        builder.never(running.desc["stat_addr"], 4)
        finish_error(builder, chain, 20000)
        builder.read(model.REG_CREDITS, chain.credits())
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_CREDIT_CLR)
        chain.credit_clear()
        builder.read(model.REG_CREDITS, 0)
        rerun_fresh(builder, chain, frames[0])
        return
    if case.get("running", 0):
        running = frames.pop(0)
        log_desc(builder, running)
        builder.push(running)
        running.number = chain.push(running.desc_addr)
        builder.poll(model.REG_STATUS, 0x700, model.PASS_DOPPLER << 8, timeout_of([running]))
        builder.line("ticks 1 1")
        chain.fail_next(model.ERR_CREDIT_OVF, model.PASS_DOPPLER)
        builder.never(running.desc["stat_addr"], 4)
    else:
        builder.line("ticks 1 1")
        chain.tick(1)
    builder.poll(model.REG_IRQ_STATUS, model.IRQ_ERROR, model.IRQ_ERROR, 20000)
    builder.wait_idle()
    builder.read(model.REG_ERR_INFO, chain.err_info)
    builder.read(model.REG_CREDITS, chain.credits())
    builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_CREDIT_CLR)
    chain.credit_clear()
    builder.read(model.REG_CREDITS, 0)
    rerun_fresh(builder, chain, frames[0])


def scenario_reset(builder, case):
    """Reset in one pass with the memory model reset too, then a fresh frame."""
    frames = new_frames(builder, case)
    failing, fresh = frames[0], frames[1]
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    log_desc(builder, failing)
    builder.push(failing)
    failing.number = chain.push(failing.desc_addr)
    pass_number = case["pass"]
    builder.poll(model.REG_STATUS, 0x700, pass_number << 8, timeout_of([failing]))
    if case.get("delay", 0):
        builder.line("wait %d" % case["delay"])
    live = case.get("live", 0)
    if live:
        builder.comment("abort, wait for idle, then reset on a live bus")
        builder.write(model.REG_CTRL, CTRL_RUN | model.CTRL_ABORT)
        builder.poll(model.REG_IRQ_STATUS, model.IRQ_ABORT, model.IRQ_ABORT, 20000)
        builder.wait_idle()
        builder.line("reset 8 live")
    else:
        builder.line("reset 8")
    chain.reset()
    builder.never(failing.desc["stat_addr"], 4)
    builder.comment("registers are back at their reset values")
    builder.read(model.REG_CTRL, model.CTRL_PWR_EN)
    builder.read(model.REG_STATUS, 0x1000, STATUS_MASK)
    builder.read(model.REG_IRQ_STATUS, 0, 0xF)
    builder.read(model.REG_ERR_INFO, 0)
    builder.read(model.REG_FRAMES_DONE, 0)
    builder.read(model.REG_CREDITS, 0)
    builder.setup()
    log_desc(builder, fresh)
    builder.push(fresh)
    fresh.number = chain.push(fresh.desc_addr)
    run_model(builder, chain, fresh)
    builder.wait_done(1, timeout_of([fresh]))
    builder.wait_idle()
    expect_outputs(builder, fresh)


def scenario_apb_reset(builder, case):
    """APB reads presented in the first cycle after reset."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    builder.line("apb_at_reset_release %03x %08x ffffffff" % (model.REG_ID, model.ID_VALUE))
    builder.line("reset 4")
    builder.line("apb_at_reset_release %03x %08x ffffffff" % (model.REG_CTRL, model.CTRL_PWR_EN))
    builder.line("reset 1")
    builder.line("apb_at_reset_release %03x %08x ffffffff" % (model.REG_STATUS, 0x1000))
    builder.line("reset 20")
    builder.read(model.REG_VERSION, model.VERSION_VALUE)
    builder.read(model.REG_CONST_SIZE, model.CONST_SIZE_VALUE)
    builder.read(model.REG_CONST_MEM, model.CONST_MEM_VALUE)
    builder.setup()
    frame = frames[0]
    builder.push(frame)
    frame.number = chain.push(frame.desc_addr)
    run_model(builder, chain, frame)
    builder.wait_done(1, timeout_of([frame]))
    builder.wait_idle()
    expect_outputs(builder, frame)


def scenario_sequence(builder, case):
    """Frames pushed one at a time; some run, others fail their check."""
    frames = new_frames(builder, case)
    chain = model.Chain(builder.mem.copy())
    builder.setup()
    done = 0
    for frame in frames:
        log_desc(builder, frame)
        builder.push(frame)
        frame.number = chain.push(frame.desc_addr)
        if frame.check[0]:
            builder.comment("check fails with code %#x field %#x" % frame.check)
            chain.run_next()
            finish_error(builder, chain, 4000)
            builder.write(model.REG_IRQ_STATUS, 0xF)
            chain.clear_irq(0xF)
            expect_nothing(builder, frame)
        else:
            run_model(builder, chain, frame)
            done += 1
            builder.wait_done(done, timeout_of([frame]))
            builder.wait_idle()
            builder.write(model.REG_IRQ_STATUS, 0xF)
            chain.clear_irq(0xF)
            expect_outputs(builder, frame)
    builder.read(model.REG_FRAMES_DONE, done)


def random_frame(rng):
    """Draw descriptor fields and generator settings that pass the check."""
    while True:
        log2n = int(rng.integers(3, 9))
        cplx = 1 if log2n == 3 else int(rng.integers(0, 2))
        log2rb = int(rng.integers(3, (log2n if cplx else log2n - 1) + 1))
        log2d = int(rng.integers(3, 7))
        c = int(rng.integers(1, 5))
        params = {
            "log2n": log2n, "cplx": cplx, "log2rb": log2rb, "log2d": log2d, "c": c,
            "log2na": int(rng.integers(3, 7)),
            "dir": int(rng.integers(1, 4)), "mode": int(rng.integers(0, 3)),
            "g": int(rng.integers(0, 5)), "tcode": int(rng.integers(0, 4)),
            "peak": int(rng.integers(0, 2)), "thresh": int(rng.integers(0, 2500)),
            "maxdet": int(rng.choice([0, 1, 17, 64, 200, 256])),
            "map16": int(rng.integers(0, 2)), "perchan": int(rng.integers(0, 2)),
            "centre": int(rng.integers(0, 2)), "shift": int(rng.integers(0, 8)),
            "offset": int(rng.integers(-3000, 3000)),
            "rmask": int(rng.choice([0xFF, 0xFF, int(rng.integers(0, 256))])),
            "dmask": int(rng.choice([default_dmask(log2d), int(rng.integers(0, 256))])),
            "amask": int(rng.integers(0, 256)),
            "window": str(rng.choice(["hann", "flat", "random", "gain"])),
            "layout": str(rng.choice(["chirp", "channel"])),
            "targets": int(rng.integers(0, 6)), "map_gap": int(rng.choice([0, 8, 64])),
        }
        fields = {k: v for k, v in params.items() if k in model.DESC_LAYOUT}
        fields.update({"pitch": 8 * (1 << log2d)})
        code, _ = model.check_descriptor(model.decode_descriptor(model.encode_descriptor(fields)))
        rb, d_count = 1 << log2rb, 1 << log2d
        if code == 0 and rb * d_count * c <= 4096:
            return params


def scenario_random(builder, case):
    """Random frames on the case's own seed, pushed back to back."""
    case["frames"] = [random_frame(builder.rng) for _ in range(case.get("count", 2))]
    scenario_frames(builder, case)


SCENARIOS = {
    "random": scenario_random,
    "frames": scenario_frames,
    "queue_full": scenario_queue_full,
    "desc_error": scenario_desc_error,
    "first_read_error": scenario_first_read_error,
    "fail": scenario_fail,
    "abort_idle": scenario_abort_idle,
    "tick": scenario_tick,
    "tick_fail": scenario_tick_fail,
    "tick_debt": scenario_tick_debt,
    "tick_settle": scenario_tick_settle,
    "credit_overflow": scenario_credit_overflow,
    "reset": scenario_reset,
    "apb_reset": scenario_apb_reset,
    "sequence": scenario_sequence,
}


def generate(name, out):
    case = read_case(name)
    builder = Builder(name)
    builder.comment("%s: %s" % (name, case["title"]))
    SCENARIOS[case["scenario"]](builder, case)
    builder.write_files(out)
    return builder


def main():
    parser = argparse.ArgumentParser(description="Write one radar chain case")
    parser.add_argument("names", nargs="*")
    parser.add_argument("--out", help="case folder (one name) or parent folder (--all)")
    parser.add_argument("--all", action="store_true", help="every case file")
    parser.add_argument("--list", action="store_true", help="print the case names")
    args = parser.parse_args()
    every = sorted(f[:-4] for f in os.listdir(CASE_DIR) if f.endswith(".txt"))
    if args.list:
        print("\n".join(every))
        return
    if args.all:
        for name in every:
            builder = generate(name, os.path.join(args.out, name))
            print("gen_cases: %s written (%d frames)" % (name, len(builder.frames)))
        return
    if len(args.names) != 1 or not args.out:
        parser.error("give one case name and --out")
    builder = generate(args.names[0], args.out)
    print("gen_cases: %s written to %s (%d frames)" % (args.names[0], args.out,
                                                        len(builder.frames)))


if __name__ == "__main__":
    main()
