#!/usr/bin/env python3
# Constrained-random job generator

import argparse
import os
import re
import sys
from dataclasses import dataclass
from typing import Callable

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gen_cases import random_values, set_scale  # noqa: E402
from wf_case import (CTRL_RUN, IRQ_ALL, REG_CTRL, REG_ERR_INFO, REG_IRQ_ENABLE,  # noqa: E402
                     REG_IRQ_STATUS, REG_JOBS_DONE, REG_STATUS, Case)
from wf_cycles import Latencies  # noqa: E402
from wf_layer import (CODE_AXI_RD, CODE_AXI_WR, CODE_OK, OP_CONV, OP_DWCONV,  # noqa: E402
                      OP_FC, SLOT_WORDS, WGT_SLOT_WORDS, Layer, check_layer, run_layer)
from wf_schedule import build_schedule  # noqa: E402

NAME = re.compile(r"^random_(err_|inflight_)?(\d+)$")
CTRL_RUN_NO_PWR = CTRL_RUN & ~0x100
LATENCIES = (1, 2, 8, 20, 40, 40, 80, 160)
READY_PERCENT = (10, 30, 50, 80, 80, 95, 100)
MAX_STEPPING = 5000
MAX_JOB_STEPPING = 10000
MAX_CASE_STEPPING = 16000
MAX_DRAWS = 400
PUSH_CYCLES = 6

# Many small layers in flight under slow write responses
INFLIGHT_LATENCIES = (1, 2, 8, 20, 40)
INFLIGHT_READY_PERCENT = (50, 80, 95, 100, 100)
INFLIGHT_COUNTS = (1, 2, 4, 8, 12, 16, 20)
INFLIGHT_MIN_LAYERS = 10
INFLIGHT_CLEAN = 0.2
INFLIGHT_KINDS = ("record", "record", "record", "store", "load", "load", "descriptor")
INFLIGHT_SPAN = 8
INFLIGHT_CASOUT = (0.6, 0.8, 0.9)
INFLIGHT_MAX_STEPPING = 600
INFLIGHT_MAX_JOB_STEPPING = 5000


class Draw:
    """Random choices of one seed, with the case they build."""

    def __init__(self, seed, name=None, stream=None, latencies=LATENCIES, ready=READY_PERCENT):
        self.seed = seed
        self.rng = np.random.default_rng(seed if stream is None else (stream, seed))
        rng = self.rng
        self.latency = int(rng.choice(latencies))
        self.ready = int(rng.choice(ready))
        self.pwr_en = rng.random() < 0.75
        self.case = Case(name or f"random_{seed}", seed,
                         Latencies(axi_latency=self.latency, ready_rate=self.ready / 100))
        self.case.next_free = 0x1000 + 8 * int(rng.integers(0, 512))

    def chance(self, p):
        return self.rng.random() < p

    def pick(self, values):
        return values[int(self.rng.integers(0, len(values)))]

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def alloc(self, nbytes):
        # Place regions at random 8-byte offsets so that bursts meet 4 KiB boundaries
        self.case.next_free += 8 * self.between(0, 300)
        return self.case.alloc(max(nbytes, 8), align=self.pick((8, 8, 64, 4096)))


def draw_slots(d, layer):
    order = [int(s) for s in d.rng.permutation(4)]
    layer.in_a, layer.in_b, layer.out_a, layer.out_b = order
    rows = len(layer.row_tiles)
    layer.in_dbl = not layer.casin and d.chance(0.7 if rows > 1 else 0.2)
    layer.out_dbl = not layer.casout and d.chance(0.7 if rows > 1 else 0.2)


def draw_tiles(d, layer):
    """Draw T among the legal even values and TG among the groups that fit a weight slot."""
    s = layer.stride
    legal = []
    for t in range(2, min(layer.out_h + (layer.out_h & 1), 254) + 1, 2):
        in_rows = layer.in_h if layer.casin else min(layer.in_h, (t - 1) * s + layer.kh)
        stored = layer.st_h if layer.casout else (t // 2 if layer.pool else t)
        if layer.casin and t < layer.out_h:
            continue
        if in_rows * layer.in_rw <= SLOT_WORDS and stored * layer.out_rw <= SLOT_WORDS:
            legal.append(t)
    if not legal:
        return False
    layer.t = d.pick(legal) if d.chance(0.6) else legal[-1]
    fit = WGT_SLOT_WORDS // layer.group_words
    if fit == 0:
        return False
    top = min(layer.ngroups, fit)
    layer.tg = d.between(1, top)
    if layer.tg == layer.ngroups and d.chance(0.2):
        layer.tg = min(255, layer.ngroups + d.between(1, 8))
    return True


def script_start(d, seed):
    """Return the script lines that set up the memory, the interrupts and CTRL of a seed."""
    return [
        f"axi {d.latency} {d.ready} {seed}",
        "mem mem.hex",
        f"apb_wr {REG_IRQ_ENABLE:03x} {IRQ_ALL:x}",
        f"apb_wr {REG_CTRL:03x} {(CTRL_RUN if d.pwr_en else CTRL_RUN_NO_PWR):x}",
    ]


def draw_precision(d, op, casin_from):
    """Return a Layer of the given type with drawn precisions and ReLU."""
    layer = Layer(op=op)
    layer.act16 = casin_from.out16 if casin_from is not None else d.chance(0.35)
    layer.wgt16 = d.chance(0.35)
    layer.out16 = d.chance(0.35)
    layer.relu = d.chance(0.5)
    return layer


def fc_shape(layer, in_c, out_c):
    """Give a fully connected layer its 1x1 shape and channel counts."""
    layer.kh = layer.kw = 1
    layer.padt = layer.padb = layer.padl = layer.padr = 0
    layer.in_w = layer.in_h = 1
    layer.in_c = in_c
    layer.out_c = out_c
    return layer


def fit_and_pool(d, layer, pool_chance):
    """Return the layer with a drawn POOL, or None when its kernel overhangs the padded map."""
    if layer.in_w + layer.padl + layer.padr < layer.kw:
        return None
    if layer.in_h + layer.padt + layer.padb < layer.kh:
        return None
    layer.pool = layer.out_w >= 2 and layer.out_h >= 2 and d.chance(pool_chance)
    return layer


def draw_shape(d, op, casin_from=None):
    """Return a Layer with drawn type, precision, kernel and shape, or None."""
    layer = draw_precision(d, op, casin_from)
    if op == OP_FC:
        return fc_shape(layer, d.pick((d.between(1, 64), d.between(1, 600), d.between(500, 3000))),
                        d.between(1, 40))
    layer.stride2 = d.chance(0.4)
    layer.kh = d.between(1, 7) if d.chance(0.5) else d.pick((1, 3, 3, 5))
    layer.kw = layer.kh if d.chance(0.6) else d.between(1, 7)
    layer.padt, layer.padb, layer.padl, layer.padr = (d.between(0, 3) for _ in range(4))
    if casin_from is not None:
        layer.casin = True
        layer.in_h, layer.in_w, layer.in_c = casin_from.st_h, casin_from.st_w, casin_from.out_c
    else:
        limit = d.pick((6, 12, 20, 34))
        layer.in_h = d.between(1, limit)
        layer.in_w = d.between(1, limit)
        layer.in_c = d.pick((d.between(1, 8), d.between(1, 24), d.between(8, 40)))
    if op == OP_DWCONV:
        layer.out_c = layer.in_c
    else:
        layer.out_c = d.pick((d.between(1, 8), d.between(1, 24), d.between(8, 40)))
    return fit_and_pool(d, layer, 0.3)


def draw_small_shape(d, op, casin_from=None):
    """Return a Layer of a tiny map with a 1x1 or 3x3 kernel, or None."""
    layer = draw_precision(d, op, casin_from)
    if op == OP_FC:
        return fc_shape(layer, d.between(1, 64), d.between(1, 16))
    layer.stride2 = d.chance(0.2)
    layer.kh = layer.kw = d.pick((1, 1, 3, 3, 3))
    pad = 1 if layer.kh == 3 else 0
    layer.padt, layer.padb, layer.padl, layer.padr = (
        pad if d.chance(0.7) else 0 for _ in range(4))
    if casin_from is not None:
        layer.casin = True
        layer.in_h, layer.in_w, layer.in_c = casin_from.st_h, casin_from.st_w, casin_from.out_c
    else:
        layer.in_h = d.between(1, 6)
        layer.in_w = d.between(1, 8)
        layer.in_c = d.pick((d.between(1, 8), d.between(1, 16)))
    if op == OP_DWCONV:
        layer.out_c = layer.in_c
    else:
        layer.out_c = d.pick((d.between(1, 8), d.between(1, 16)))
    return fit_and_pool(d, layer, 0.2)


@dataclass
class Style:
    """Layer shapes, operations and limits of one family of seeds."""

    shape: Callable
    ops: tuple
    casout: float
    max_stepping: int
    max_job_stepping: int


BROAD = Style(draw_shape, (OP_CONV, OP_CONV, OP_DWCONV, OP_FC), 0.3, MAX_STEPPING,
              MAX_JOB_STEPPING)
SMALL_OPS = (OP_CONV, OP_CONV, OP_CONV, OP_DWCONV, OP_DWCONV, OP_FC)


def draw_operands(d, layer, inputs):
    zeros = d.pick((0.0, 0.0, 0.3, 0.7))
    if layer.op == OP_DWCONV:
        shape = (layer.out_c, layer.kh, layer.kw)
    elif layer.op == OP_FC:
        shape = (layer.out_c, layer.in_c)
    else:
        shape = (layer.out_c, layer.kh, layer.kw, layer.in_c)
    layer.weights = random_values(d.rng, shape, layer.wgt16, zeros)
    grid = np.asarray(inputs).reshape((1, 1, -1)) if layer.op == OP_FC else np.asarray(inputs)
    set_scale(layer, grid, d.rng, spread=d.pick((0.6, 1.3, 3.0)))


def place(d, layer, inputs, source=None):
    """Place pitches, addresses, input map and weights of a drawn layer."""
    c = d.case
    chained = source is not None and not layer.casin
    if layer.casin:
        layer.in_pitch = 0
    elif chained:
        layer.in_addr, layer.in_pitch = source.out_addr, source.out_pitch
    else:
        layer.in_pitch = layer.in_w * layer.in_wpp + (d.between(0, 3) if d.chance(0.3) else 0)
        layer.in_addr = d.alloc(8 * layer.in_h * layer.in_pitch)
        grid = np.asarray(inputs).reshape((1, 1, -1)) if layer.op == OP_FC else inputs
        c.put_map(layer.in_addr, layer.in_pitch, grid, layer.act16)
    layer.w_addr = d.alloc(8 * layer.ngroups * layer.group_words)
    if layer.casout:
        layer.out_pix = layer.out_pitch = 0
        layer.out_addr = 0
    else:
        layer.out_pix = layer.out_wpp + (d.between(1, 2) if d.chance(0.2) else 0)
        layer.out_pitch = layer.st_w * layer.out_pix + (d.between(1, 4) if d.chance(0.3) else 0)
        layer.out_addr = d.alloc(8 * layer.st_h * layer.out_pitch)


def draw_layer(d, first, last, previous, previous_outputs, style=BROAD):
    """Draw one legal layer of a job; return (layer, inputs, chained) or None."""
    cascade = (previous is not None and previous.casout)
    chain = (previous is not None and not cascade and previous.op != OP_FC
             and previous.out_pix == previous.out_wpp and d.chance(0.5))
    if cascade:
        op = OP_CONV if d.chance(0.6) else OP_DWCONV
        layer = style.shape(d, op, casin_from=previous)
        inputs = previous_outputs
    elif chain:
        op = d.pick(style.ops)
        layer = style.shape(d, op)
        if layer is None:
            return None
        height, width, channels = previous_outputs.shape
        if op == OP_FC:
            return None
        layer.in_h, layer.in_w, layer.in_c = height, width, channels
        layer.act16 = previous.out16
        if op == OP_DWCONV:
            layer.out_c = channels
        if layer.in_w + layer.padl + layer.padr < layer.kw:
            return None
        if layer.in_h + layer.padt + layer.padb < layer.kh:
            return None
        layer.pool = layer.pool and layer.out_w >= 2 and layer.out_h >= 2
        inputs = previous_outputs
    else:
        op = d.pick(style.ops)
        layer = style.shape(d, op)
        if layer is None:
            return None
        shape = (layer.in_c,) if op == OP_FC else (layer.in_h, layer.in_w, layer.in_c)
        inputs = random_values(d.rng, shape, layer.act16, d.pick((0.0, 0.0, 0.4, 0.8)))
    if layer is None:
        return None
    if layer.out_w > 1023 or layer.out_h > 1023 or layer.group_words > 16383:
        return None

    # Keep the output on chip for the next layer now and then
    if not last and layer.op != OP_FC and d.chance(style.casout):
        layer.casout = True
        layer.next_s2 = 0
    if layer.op != OP_FC and not draw_tiles(d, layer):
        return None
    if layer.op != OP_FC:
        draw_slots(d, layer)
    else:
        order = [int(s) for s in d.rng.permutation(4)]
        layer.in_a, layer.out_a = order[0], order[1]
    if cascade:
        layer.in_a = previous.out_a
        others = [s for s in range(4) if s != layer.in_a]
        layer.out_a, layer.out_b = (int(s) for s in d.rng.permutation(others)[:2])
    if layer.op == OP_FC:
        in_chunks = -(-layer.in_c // 16)
        if in_chunks > 8 * (SLOT_WORDS // layer.wpc):
            return None
    draw_operands(d, layer, inputs)
    return layer, inputs, chain


def cost(layer, inputs):
    return build_schedule(layer, inputs).stepping


def draw_job(d, count, style=BROAD):
    """Draw a job of count layers that passes the descriptor check; return its layers."""
    for _ in range(MAX_DRAWS):
        saved = dict(d.case.memory), dict(d.case.state), d.case.next_free
        layers, outputs, previous, total = [], None, None, 0
        for index in range(count):
            drawn = None
            for _ in range(MAX_DRAWS):
                drawn = draw_layer(d, index == 0, index == count - 1, previous, outputs, style)
                if drawn is None:
                    continue
                layer, inputs, _ = drawn
                if layer.casout and index + 1 < count:
                    layer.next_s2 = 0
                stepping = cost(layer, inputs)
                if stepping > style.max_stepping:
                    drawn = None
                    continue
                break
            if drawn is None:
                break
            layer, inputs, chained = drawn
            place(d, layer, inputs, source=previous if chained else None)
            layers.append(layer)
            total += cost(layer, inputs)
            outputs = run_layer(layer, inputs.reshape(1, 1, -1) if layer.op == OP_FC else
                                inputs)
            previous = layer
        if len(layers) == count and total <= style.max_job_stepping and legal(layers):
            return layers
        d.case.memory, d.case.state, d.case.next_free = saved
    raise RuntimeError(f"seed {d.seed}: no legal job after {MAX_DRAWS} draws")


def legal(layers):
    """Fix the cascade strides and check every descriptor of a job."""
    for index, layer in enumerate(layers):
        nxt = layers[index + 1] if index + 1 < len(layers) else None
        if layer.casout and nxt is not None:
            layer.next_s2 = nxt.s2
    for index, layer in enumerate(layers):
        prev = layers[index - 1] if index else None
        nxt = layers[index + 1] if index + 1 < len(layers) else None
        if check_layer(layer, prev, nxt, index == 0, nxt is None) != CODE_OK:
            return False
    return True


def random_case(seed):
    """Build the case of one seed: up to four jobs of up to three layers."""
    d = Draw(seed)
    c = d.case
    c.total_tolerance = None
    jobs = []
    stepping = 0
    for _ in range(d.pick((1, 1, 2, 2, 3, 4))):
        count = d.pick((1, 1, 2, 2, 3))
        layers = draw_job(d, count)
        jobs.append(c.add_job(layers))
        stepping += sum(s.stepping for s in jobs[-1]["schedules"])
        if stepping > MAX_CASE_STEPPING:
            break

    # Draw the pauses before the pushes and tell the cycle model when each job arrives
    pauses = [d.between(1, 400) if d.chance(0.3) else 0 for _ in jobs]
    for index, job in enumerate(jobs):
        job["push_time"] = sum(pauses[1:index + 1]) + PUSH_CYCLES * index
    c.finish()
    assert c.err_info is None, f"seed {seed}: drawn job fails with {c.err_info:#x}"

    # Push every job, some of them with a pause, and wait until the block is idle
    c.notes.append(f"axi latency {d.latency}, ready {d.ready}%, "
                   f"power control {'on' if d.pwr_en else 'off'}")
    c.notes.append("cycles are reported against the model, not judged")
    c.script += script_start(d, seed)
    for job, pause in zip(jobs, pauses):
        if pause:
            c.line(f"cycles {pause}")
        c.push(job)
    budget = 4 * sum(r["total"] for r in c.layer_records) + 20000
    c.line(f"wait_idle {budget}")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 1 f")
    c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} {c.jobs_done:x} ffffffff")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
    c.line("dump dump.hex")
    c.line("end")
    return c


def input_row(layer):
    """Return the first input row that some row tile of a layer loads, drawn by tile."""
    rows = []
    for y_lo, y_hi in layer.row_tiles:
        touched = [r for y in range(y_lo, y_hi)
                   for r in range(y * layer.stride - layer.padt,
                                  y * layer.stride - layer.padt + layer.kh)
                   if 0 <= r < layer.in_h]
        if touched:
            rows.append(min(touched))
    return rows


def error_targets(layers, index):
    """Return (label, command, lo, hi, code) for each transfer of a layer that may fail."""
    layer = layers[index]
    targets = [("weights", "rd_err", layer.w_addr,
                layer.w_addr + 8 * layer.ngroups * layer.group_words, CODE_AXI_RD)]
    if not layer.casin:
        if layer.op == OP_FC:
            targets.append(("input vector", "rd_err", layer.in_addr,
                            layer.in_addr + 8 * layer.in_wpp, CODE_AXI_RD))
        for row in input_row(layer):
            lo = layer.in_addr + 8 * row * layer.in_pitch
            targets.append((f"input row {row}", "rd_err", lo, lo + 8 * layer.in_w * layer.in_wpp,
                            CODE_AXI_RD))
    if not layer.casout:
        for row in range(layer.st_h):
            lo = layer.out_addr + 8 * row * layer.out_pitch
            targets.append((f"output row {row}", "wr_err", lo,
                            lo + 8 * layer.st_w * layer.out_pix, CODE_AXI_WR))
    return targets


def error_case(seed):
    """Build queued jobs of a seed and fail one transfer of one layer in them."""
    d = Draw(seed, name=f"random_err_{seed}", stream=1)
    c = d.case
    c.total_tolerance = None
    drawn = [draw_job(d, d.pick((1, 2, 2, 3))) for _ in range(d.pick((2, 2, 3, 4)))]

    # Pick the failing layer and one of its transfers; a descriptor read for a CASOUT
    # predecessor's check is left out, because it belongs to either layer
    failing_job = d.between(0, len(drawn) - 1)
    layers = drawn[failing_job]
    index = d.between(0, len(layers) - 1)
    targets = error_targets(layers, index)
    if index == 0 or not layers[index - 1].casout:
        targets.append(("descriptor", "rd_err", 0, 32, CODE_AXI_RD))
    label, command, lo, hi, code = targets[d.between(0, len(targets) - 1)]

    # Jobs before it complete, and later layers may store before the error response
    jobs = []
    for number, job_layers in enumerate(drawn):
        if number < failing_job:
            jobs.append(c.add_job(job_layers))
        elif number == failing_job:
            jobs.append(c.add_job(job_layers, axi_error=(index, code)))
        else:
            jobs.append(c.add_job(job_layers, run=False))
    later = layers[index + 1:] + [x for job_layers in drawn[failing_job + 1:] for x in job_layers]
    for layer in later:
        if not layer.casout:
            c.may_write.append((layer.out_addr, layer.out_addr + 8 * layer.st_h * layer.out_pitch))
    if label == "descriptor":
        lo += jobs[failing_job]["desc_addr"] + 64 * index
        hi += jobs[failing_job]["desc_addr"] + 64 * index
    pauses = [d.between(1, 400) if d.chance(0.3) else 0 for _ in jobs]
    for number, job in enumerate(jobs):
        job["push_time"] = sum(pauses[1:number + 1]) + PUSH_CYCLES * number
    c.finish()
    err_info = code | index << 8 | jobs[failing_job]["number"] << 24
    assert c.err_info == err_info

    # Push every job, wait for the drain and check that only the earlier jobs completed
    c.notes.append(f"axi latency {d.latency}, ready {d.ready}%, "
                   f"power control {'on' if d.pwr_en else 'off'}")
    c.notes.append(f"{command} on the {label} of layer {failing_job}.{index}")
    c.notes.append("cycles are reported against the model, not judged")
    c.script += script_start(d, seed) + [
        f"# {command} on the {label} of layer {index} of job {failing_job}",
        f"{command} {lo:x} {hi:x}",
    ]
    for job, pause in zip(jobs, pauses):
        if pause:
            c.line(f"cycles {pause}")
        c.push(job)
    budget = 4 * sum(r["total"] for r in c.layer_records) + 40000
    c.line(f"wait_idle {budget}")
    c.line(f"apb_rd {REG_IRQ_STATUS:03x} 2 6")
    c.line(f"apb_rd {REG_ERR_INFO:03x} {err_info:x} ff00ffff")
    c.line(f"apb_rd {REG_STATUS:03x} 4 77")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} {c.jobs_done:x} ffffffff")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
    c.line("clear_err")
    c.line("dump dump.hex")
    c.line("end")
    return c


def write_delay(d):
    return d.pick((d.between(200, 800), d.between(800, 2000), d.between(1500, 4000)))


def failing_bursts(layers, index, desc):
    """Return (label, kind, command, address, code) for the first burst of each transfer."""
    layer = layers[index]
    bursts = [("status record", "record", "wr_err_burst", desc + 32, CODE_AXI_WR),
              ("weights", "load", "rd_err_burst", layer.w_addr, CODE_AXI_RD)]
    if index == 0 or not layers[index - 1].casout:
        bursts.append(("descriptor", "descriptor", "rd_err_burst", desc, CODE_AXI_RD))
    if not layer.casin:
        if layer.op == OP_FC:
            bursts.append(("input vector", "load", "rd_err_burst", layer.in_addr, CODE_AXI_RD))
        else:
            for row in input_row(layer):
                bursts.append((f"input row {row}", "load", "rd_err_burst",
                               layer.in_addr + 8 * row * layer.in_pitch, CODE_AXI_RD))
    if not layer.casout:
        for row in range(layer.st_h):
            bursts.append((f"output row {row}", "store", "wr_err_burst",
                           layer.out_addr + 8 * row * layer.out_pitch, CODE_AXI_WR))
    return bursts


def pick_failing_burst(d, jobs, kind, crowded):
    """Return (job, layer, burst) of a failing burst of a kind, on any layer that has one.

    A crowded draw takes the layer with the most CASOUT layers among the next
    INFLIGHT_SPAN layers for a status record, and among the previous ones otherwise.
    """
    places = [(number, n) for number, job in enumerate(jobs) for n in range(len(job["layers"]))]
    bursts = [failing_bursts(jobs[number]["layers"], n, jobs[number]["desc_addr"] + 64 * n)
              for number, n in places]
    candidates = [p for p in range(len(places)) if any(b[1] == kind for b in bursts[p])]
    candidates = candidates or list(range(len(places)))

    # Cascaded layers complete quickly, so their records pile up while responses are slow
    if crowded:
        casout = [jobs[number]["layers"][n].casout for number, n in places]
        if kind == "record":
            scores = [sum(casout[p + 1:p + 1 + INFLIGHT_SPAN]) for p in candidates]
        else:
            scores = [sum(casout[max(0, p - INFLIGHT_SPAN):p]) for p in candidates]
        candidates = [p for p, score in zip(candidates, scores) if score >= max(scores) - 1]
    place = d.pick(candidates)
    chosen = [b for b in bursts[place] if b[1] == kind] or bursts[place]
    return places[place] + (d.pick(chosen),)


def fail_layer(c, jobs, failing_job, index, code, record):
    """Turn a case modelled without errors into one whose layer index of a job fails.

    Jobs before the failing one complete. Layers before the failing layer keep their
    outputs and records, and so does the output of a layer whose record fails, because
    that record waits for every store response. The failing layer may write its map
    otherwise, every later layer may write its map, and the record of every later layer
    goes to the testbench, which judges it against the error response.
    """
    c.completed = jobs[:failing_job]
    c.jobs_done = failing_job
    c.err_info = code | index << 8 | jobs[failing_job]["number"] << 24
    failing = jobs[failing_job]["records"][index]
    c.layer_records.remove(failing)
    if record:
        desc = int(failing["desc"], 16)
        c.may_write.append((desc + 32, desc + 64))
    cut = [(job, n) for number, job in enumerate(jobs) for n in range(len(job["layers"]))
           if (number, n) >= (failing_job, index)]
    for position, (job, n) in enumerate(cut):
        layer = job["layers"][n]
        if position:
            c.later_records.append(job["records"][n])
        elif record:
            continue
        if layer.casout:
            continue
        lo, hi = layer.out_addr, layer.out_addr + 8 * layer.st_h * layer.out_pitch
        c.may_write.append((lo, hi))
        for word in [w for w in c.writes if lo <= 8 * w < hi]:
            del c.writes[word]


def inflight_case(seed):
    """Build queued jobs of many small layers under slow write responses, most with one error."""
    d = Draw(seed, name=f"random_inflight_{seed}", stream=2, latencies=INFLIGHT_LATENCIES,
             ready=INFLIGHT_READY_PERCENT)
    c = d.case
    c.total_tolerance = None
    delay = write_delay(d)
    counts = [d.pick(INFLIGHT_COUNTS) for _ in range(d.pick((2, 3, 3, 4, 4)))]
    while sum(counts) < INFLIGHT_MIN_LAYERS:
        counts[d.between(0, len(counts) - 1)] += d.pick(INFLIGHT_COUNTS)
    style = Style(draw_small_shape, SMALL_OPS, d.pick(INFLIGHT_CASOUT), INFLIGHT_MAX_STEPPING,
                  INFLIGHT_MAX_JOB_STEPPING)
    drawn = [draw_job(d, count, style) for count in counts]
    jobs = [c.add_job(layers) for layers in drawn]
    pauses = [d.between(1, 400) if d.chance(0.2) else 0 for _ in jobs]
    for number, job in enumerate(jobs):
        job["push_time"] = sum(pauses[1:number + 1]) + PUSH_CYCLES * number
    c.finish()

    # Pick the failing burst, mostly a status record with many later layers behind it
    failure = None
    if not d.chance(INFLIGHT_CLEAN):
        kind = d.pick(INFLIGHT_KINDS)
        failing_job, index, burst = pick_failing_burst(d, jobs, kind, d.chance(0.75))
        label, kind, command, addr, code = burst
        fail_layer(c, jobs, failing_job, index, code, kind == "record")
        failure = (failing_job, index, label, command, addr)

    # Vary the write delay while the jobs run now and then
    changes = []
    if d.chance(0.4):
        changes = [(d.between(300, 4000), write_delay(d)) for _ in range(d.between(1, 2))]

    c.notes.append(f"axi latency {d.latency}, ready {d.ready}%, "
                   f"power control {'on' if d.pwr_en else 'off'}, "
                   f"write responses {delay} cycles after the last beat")
    if failure:
        failing_job, index, label, command, _ = failure
        c.notes.append(f"{command} on the {label} of layer {failing_job}.{index}")
    else:
        c.notes.append("no failing transfer")
    c.notes.append("cycles are reported against the model, not judged")

    # Push every job, some after a pause, with the error burst armed
    c.script += script_start(d, seed) + [
        f"wr_resp {delay}",
    ]
    if failure:
        failing_job, index, label, command, addr = failure
        c.line(f"# {command} on the {label} of layer {index} of job {failing_job}")
        c.line(f"{command} {addr:x}")
    for job, pause in zip(jobs, pauses):
        if pause:
            c.line(f"cycles {pause}")
        c.push(job)
    for wait, cycles in changes:
        c.line(f"cycles {wait}")
        c.line(f"wr_resp {cycles}")

    # Wait for the end or the drain, then check which jobs completed
    slowest = max([delay] + [cycles for _, cycles in changes])
    layers = sum(len(layers) for layers in drawn)
    budget = 4 * sum(r["total"] for r in c.layer_records) + 3 * slowest * layers + 40000
    c.line(f"wait_idle {budget}")
    if failure:
        c.line(f"apb_rd {REG_IRQ_STATUS:03x} 2 6")
        c.line(f"apb_rd {REG_ERR_INFO:03x} {c.err_info:x} ff00ffff")
        c.line(f"apb_rd {REG_STATUS:03x} 4 77")
    else:
        c.line(f"apb_rd {REG_IRQ_STATUS:03x} 1 f")
        c.line(f"apb_rd {REG_STATUS:03x} 0 77")
    c.line(f"apb_rd {REG_JOBS_DONE:03x} {c.jobs_done:x} ffffffff")
    c.line(f"apb_wr {REG_IRQ_STATUS:03x} f")
    c.line("clear_err")
    c.line("dump dump.hex")
    c.line("end")
    return c


def main():
    parser = argparse.ArgumentParser(description="Generate constrained-random job cases")
    parser.add_argument("--out", required=True, help="folder for the cases")
    parser.add_argument("--describe", action="store_true", help="print every layer drawn")
    parser.add_argument("names", nargs="+",
                        help="random_N, random_err_N or random_inflight_N names, "
                             "or seeds of random_N")
    args = parser.parse_args()
    for name in args.names:
        match = NAME.match(name)
        seed = int(match.group(2)) if match else int(name)
        family = match.group(1) if match else None
        if family == "err_":
            c = error_case(seed)
        elif family == "inflight_":
            c = inflight_case(seed)
        else:
            c = random_case(seed)
        path = c.write(args.out)
        total = sum(r["total"] for r in c.layer_records)
        print(f"{c.name}: {len(c.jobs)} jobs, {len(c.layer_records)} layers, "
              f"{len(c.writes)} output words, predicted {total} cycles, "
              f"{', '.join(c.notes[:-1])} -> {os.path.relpath(path)}")
        if args.describe:
            for record in c.layer_records:
                print(f"  {record['job']}.{record['layer']} {record['shape']}")


if __name__ == "__main__":
    main()
